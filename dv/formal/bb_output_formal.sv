// Ordering and accounting harness of the LLR output, for proofs and simulation
module bb_output_formal
  import bb_pkg::*;
#(
    parameter int unsigned SKID_DEPTH = 4,
    parameter int unsigned SEQ_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic lane0_valid,
    input logic lane0_last,
    input logic lane1_valid,
    input logic lane1_last,
    input logic m_axis_llr_tready
);

  // Each accepted beat carries its sequence number in the low LLR bits. The
  // numbers wrap, which is safe while a symbol is shorter than 2^SEQ_W beats.
  localparam int unsigned SLOTS = SKID_DEPTH + 1;
  localparam int unsigned IN_TO_ARRIVAL = 3;
  // marker count, the low field of a marker beat
  localparam int unsigned COUNT_W = 32;
  // cycles of TREADY high after which an accepted beat must be gone
  localparam int unsigned PROGRESS = SLOTS + IN_TO_ARRIVAL + 2;
  localparam int unsigned RUN_W = $clog2(PROGRESS + 1);

  function automatic bb_cfg_t small_cfg();
    bb_cfg_t cfg;
    cfg            = BB_CFG_PRODUCT;
    cfg.skid_depth = SKID_DEPTH;
    return cfg;
  endfunction

  localparam bb_cfg_t CFG = small_cfg();

  // stamped inputs
  logic         [SEQ_W-1:0] accepted;
  bb_lane_rsp_t             lane0_stamped;
  bb_lane_rsp_t             lane1_stamped;
  logic                     in_beat;
  logic                     in_last;

  // Payload and tags other than the sequence number and TLAST stay zero,
  // because the control path never looks at them.
  always_comb begin
    lane0_stamped                = '0;
    lane1_stamped                = '0;
    lane0_stamped.llr[SEQ_W-1:0] = accepted;
    lane1_stamped.llr[SEQ_W-1:0] = accepted;
    lane0_stamped.meta.last      = lane0_last;
    lane1_stamped.meta.last      = lane1_last;
  end

  assign in_beat = lane0_valid || lane1_valid;
  assign in_last = lane1_valid ? lane1_last : lane0_last;

  // unit under proof
  logic                           m_axis_llr_tvalid;
  // only the hold check reads every payload bit
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [BB_LLR_BITS-1:0] m_axis_llr_tdata;
  bb_llr_user_t                   m_axis_llr_tuser;
  logic                           m_axis_llr_tlast;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           overrun_event;
  // the packet id of a drop is not checked here
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [   BB_PKT_W-1:0] overrun_pkt;
  /* verilator lint_on UNUSEDSIGNAL */

  bb_output #(
      .CFG   (CFG),
      .rsp_t (bb_lane_rsp_t),
      .user_t(bb_llr_user_t)
  ) u_output (
      .clk              (clk),
      .rst_n            (rst_n),
      .lane0_valid      (lane0_valid),
      .lane0_rsp        (lane0_stamped),
      .lane1_valid      (lane1_valid),
      .lane1_rsp        (lane1_stamped),
      .time_base        ('0),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .overrun_event    (overrun_event),
      .overrun_pkt      (overrun_pkt)
  );

  // output beat decode
  logic [COUNT_W-1:0] marker_count;
  logic               out_transfer;
  logic               out_data;
  logic               out_is_marker;
  logic [  SEQ_W-1:0] out_seq;
  logic [  SEQ_W-1:0] out_count;

  assign marker_count  = m_axis_llr_tdata[COUNT_W-1:0];
  assign out_transfer  = m_axis_llr_tvalid && m_axis_llr_tready;
  assign out_is_marker = m_axis_llr_tuser.flags.marker;
  assign out_data      = out_transfer && !out_is_marker;
  assign out_seq       = m_axis_llr_tdata[SEQ_W-1:0];
  assign out_count     = marker_count[SEQ_W-1:0];

  // Beats are accounted for when they leave as data or when a marker that
  // counts them leaves. Dropped beats are counted from the overrun pulses.
  logic [SEQ_W-1:0] accounted;
  logic [SEQ_W-1:0] closed;
  logic [SEQ_W-1:0] data_out;
  logic [SEQ_W-1:0] dropped;
  logic [SEQ_W-1:0] marked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted  <= '0;
      closed    <= '0;
      accounted <= '0;
      data_out  <= '0;
      dropped   <= '0;
      marked    <= '0;
    end else begin
      if (in_beat) begin
        accepted <= accepted + SEQ_W'(1);
      end
      if (in_beat && in_last) begin
        closed <= accepted + SEQ_W'(1);
      end
      if (out_data) begin
        accounted <= accounted + SEQ_W'(1);
        data_out  <= data_out + SEQ_W'(1);
      end else if (out_transfer) begin
        accounted <= accounted + out_count;
        marked    <= marked + out_count;
      end
      if (overrun_event) begin
        dropped <= dropped + SEQ_W'(1);
      end
    end
  end

  // Dropped beats not yet in a marker that has left. The drop of a closing
  // beat is pulsed one cycle after its marker is written, so the pulse of the
  // current cycle is counted too.
  logic [SEQ_W-1:0] unmarked;
  assign unmarked = dropped + SEQ_W'(overrun_event) - marked;

  // arrival pipeline, three cycles from the lane to the arrival stage
  logic [IN_TO_ARRIVAL-1:0]            arrive_valid;
  logic [IN_TO_ARRIVAL-1:0][SEQ_W-1:0] arrive_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_valid <= '0;
      arrive_seq   <= '0;
    end else begin
      arrive_valid <= {arrive_valid[IN_TO_ARRIVAL-2:0], in_beat};
      arrive_seq   <= {arrive_seq[IN_TO_ARRIVAL-2:0], accepted};
    end
  end

  // progress window
  logic [   RUN_W-1:0]            ready_run;
  logic [PROGRESS-1:0][SEQ_W-1:0] accepted_past;
  logic [PROGRESS-1:0][SEQ_W-1:0] closed_past;
  logic                           settled;
  logic [   SEQ_W-1:0]            recent;
  logic [   SEQ_W-1:0]            since_close;
  logic [   SEQ_W-1:0]            kept_in;
  logic [   SEQ_W-1:0]            owed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_run     <= '0;
      accepted_past <= '0;
      closed_past   <= '0;
    end else begin
      if (!m_axis_llr_tready) begin
        ready_run <= '0;
      end else if (ready_run != RUN_W'(PROGRESS)) begin
        ready_run <= ready_run + RUN_W'(1);
      end
      accepted_past <= {accepted_past[PROGRESS-2:0], accepted};
      closed_past   <= {closed_past[PROGRESS-2:0], closed};
    end
  end

  // Every count is taken back from the newest beat, so that no difference
  // wraps. Kept beats still inside must all be recent ones, and the beats not
  // accounted for must all follow the TLAST seen PROGRESS cycles ago.
  assign settled     = ready_run == RUN_W'(PROGRESS);
  assign recent      = accepted - accepted_past[PROGRESS-1];
  assign since_close = accepted - closed_past[PROGRESS-1];
  assign kept_in     = accepted - data_out - dropped;
  assign owed        = accepted - accounted;

  // check enable, from the second cycle after reset
  logic [1:0] armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= '0;
    end else begin
      armed <= {armed[0], 1'b1};
    end
  end

  logic arrival_shown;
  assign arrival_shown = m_axis_llr_tvalid && !out_is_marker
      && out_seq == arrive_seq[IN_TO_ARRIVAL-1];

`ifdef FORMAL
  // The prover takes one clocked expression per property, so every
  // implication is written as a disjunction.

  // Reset is held in the first cycle only. The prover starts from the
  // declared value of this flag.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (started == rst_n);
  end

  f_one_lane :
  assume property (@(posedge clk) !(lane0_valid && lane1_valid));

  // The checks are split in groups, each run on its own, which keeps every
  // proof small. The hold check alone pulls every payload bit in.
`ifdef FORMAL_HOLD
  logic                           stalled;
  logic         [BB_LLR_BITS-1:0] stalled_data;
  bb_llr_user_t                   stalled_user;
  logic                           stalled_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled <= 1'b0;
    end else begin
      stalled <= m_axis_llr_tvalid && !m_axis_llr_tready;
    end
  end

  always_ff @(posedge clk) begin
    stalled_data <= m_axis_llr_tdata;
    stalled_user <= m_axis_llr_tuser;
    stalled_last <= m_axis_llr_tlast;
  end

  f_hold :
  assert property (@(posedge clk) !armed[1] || !stalled || (m_axis_llr_tvalid
                   && m_axis_llr_tdata == stalled_data && m_axis_llr_tuser == stalled_user
                   && m_axis_llr_tlast == stalled_last));
`elsif FORMAL_LATENCY
  f_latency :
  assert property (@(posedge clk) !armed[1] || !arrive_valid[IN_TO_ARRIVAL-1]
                   || arrive_seq[IN_TO_ARRIVAL-1] != accounted || arrival_shown);
`elsif FORMAL_PROGRESS
  f_kept_leave :
  assert property (@(posedge clk) !settled || kept_in <= recent);
  f_closed_leave :
  assert property (@(posedge clk) !settled || owed <= since_close);
`else
  f_order :
  assert property (@(posedge clk) !armed[1] || !out_data || out_seq == accounted);
  f_marker_count :
  assert property (@(posedge clk) !armed[1] || !out_transfer || !out_is_marker
                   || (out_count != '0 && out_count <= unmarked
                   && marker_count[COUNT_W-1:SEQ_W] == '0));
`endif
`else
  a_one_lane :
  assert property (@(posedge clk) disable iff (!armed[1]) !(lane0_valid && lane1_valid));

  // in order, no duplicate, skips exactly the beats counted by markers
  a_order :
  assert property (@(posedge clk) disable iff (!armed[1]) out_data |-> out_seq == accounted);
  a_marker_count :
  assert property (@(posedge clk) disable iff (!armed[1]) out_transfer && out_is_marker
                   |-> out_count != '0 && out_count <= unmarked
                   && marker_count[COUNT_W-1:SEQ_W] == '0);
  a_hold :
  assert property (@(posedge clk) disable iff (!armed[1]) m_axis_llr_tvalid
                   && !m_axis_llr_tready |=> m_axis_llr_tvalid && $stable(
      m_axis_llr_tdata
  ) && $stable(
      m_axis_llr_tuser
  ) && $stable(
      m_axis_llr_tlast
  ));

  // an arrival with nothing older outstanding is shown at once
  a_latency :
  assert property (@(posedge clk) disable iff (!armed[1]) arrive_valid[IN_TO_ARRIVAL-1]
                   && arrive_seq[IN_TO_ARRIVAL-1] == accounted |-> arrival_shown);

  // bounded progress under TREADY high
  a_kept_leave :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> kept_in <= recent);
  a_closed_leave :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> owed <= since_close);
`endif

endmodule
