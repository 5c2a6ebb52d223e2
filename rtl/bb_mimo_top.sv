// Butterbur-MIMO top level
//
// Channel estimates pass ingest and the sorted QR into one of two channel-memory
// banks. Received vectors pass ingest, read their row, are rotated and go to
// the lane given by the parity of their join cycle. Both lanes have the same
// latency, so the output merge needs no arbitration and order is kept.
module bb_mimo_top
  import bb_pkg::*;
#(
    parameter bb_cfg_t CFG = BB_CFG_PRODUCT
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic [11:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    output logic irq,

    // channel estimates
    input  logic                                     s_axis_chan_tvalid,
    output logic                                     s_axis_chan_tready,
    input  logic [BB_BEAT_ENTRIES*2*BB_SAMPLE_W-1:0] s_axis_chan_tdata,
    input  logic [        $bits(bb_chan_user_t)-1:0] s_axis_chan_tuser,
    input  logic                                     s_axis_chan_tlast,

    // received vectors
    input  logic                                  s_axis_rx_tvalid,
    output logic                                  s_axis_rx_tready,
    input  logic [CFG.antennas*2*BB_SAMPLE_W-1:0] s_axis_rx_tdata,
    input  logic [       $bits(bb_rx_user_t)-1:0] s_axis_rx_tuser,
    input  logic                                  s_axis_rx_tlast,

    // a-priori LLRs
    input  logic                              s_axis_prior_tvalid,
    output logic                              s_axis_prior_tready,
    input  logic [           BB_LLR_BITS-1:0] s_axis_prior_tdata,
    input  logic [$bits(bb_prior_user_t)-1:0] s_axis_prior_tuser,
    /* verilator lint_off UNUSEDSIGNAL */  // TLAST of the a-priori input has no meaning
    input  logic                              s_axis_prior_tlast,
    /* verilator lint_on UNUSEDSIGNAL */

    // LLRs
    output logic                            m_axis_llr_tvalid,
    input  logic                            m_axis_llr_tready,
    output logic [         BB_LLR_BITS-1:0] m_axis_llr_tdata,
    output logic [$bits(bb_llr_user_t)-1:0] m_axis_llr_tuser,
    output logic                            m_axis_llr_tlast
);

  localparam int unsigned LANES = 2;
  localparam int unsigned COUNT_W = $clog2(CFG.desc_depth + 1);

  // reset
  logic rst_n_sync;

  bb_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  // lane parity, sampled at the join
  logic cycle_parity;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      cycle_parity <= 1'b0;
    end else begin
      cycle_parity <= !cycle_parity;
    end
  end

  // registers and time base
  logic                                             enable;
  bb_settings_t                                     settings;
  logic         [BB_PRIOR_WAIT_W-1:0]               prior_wait;
  logic                                             desc_push;
  bb_desc_t                                         desc;
  logic                                             time_load;
  logic         [      BB_TIME_W-1:0]               time_load_value;
  logic         [      BB_TIME_W-1:0]               time_base;
  logic         [        COUNT_W-1:0]               queue_count;
  bb_events_t                                       events;
  bb_events_t                                       front_events;
  logic         [      BB_EVENTS-1:0][BB_PKT_W-1:0] event_pkt;
  logic         [      BB_EVENTS-1:0][BB_PKT_W-1:0] front_event_pkt;
  logic                                             overrun_event;
  logic         [       BB_PKT_W-1:0]               overrun_pkt;

  bb_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .enable         (enable),
      .settings       (settings),
      .prior_wait     (prior_wait),
      .desc_push      (desc_push),
      .desc           (desc),
      .time_load      (time_load),
      .time_load_value(time_load_value),
      .time_base      (time_base),
      .queue_count    (3'(queue_count)),
      .events         (events),
      .event_pkt      (event_pkt)
  );

  bb_timebase u_timebase (
      .clk       (clk),
      .rst_n     (rst_n_sync),
      .load      (time_load),
      .load_value(time_load_value),
      .time_base (time_base)
  );

  // events of the front end and the output
  always_comb begin
    events                   = front_events;
    events.overrun           = overrun_event;
    event_pkt                = front_event_pkt;
    event_pkt[BB_EV_OVERRUN] = overrun_pkt;
  end

  // ingest
  logic                                      qr_in_valid;
  logic                                      qr_in_ready;
  bb_qr_req_t                                qr_in_req;
  logic                                      qr_out_valid;
  bb_qr_rsp_t                                qr_out_rsp;
  logic                                      claim;
  logic                                      claim_bank;
  bb_settings_t                              claim_settings;
  logic                                      chan_end;
  logic                                      chan_end_bank;
  logic         [BB_NSC_W-1:0]               chan_end_rows;
  logic         [         1:0]               bank_free;
  logic         [         1:0]               bank_ready;
  logic         [         1:0][BB_NSC_W-1:0] bank_rows;
  bb_settings_t [         1:0]               bank_settings;
  logic         [         1:0]               bank_release;
  logic         [         1:0]               bank_data_done;
  logic                                      read_valid;
  logic                                      read_bank;
  logic         [ BB_SC_W-1:0]               read_addr;
  logic                                      ingest_valid;
  bb_vec_t                                   ingest_vec;

  bb_ingest #(
      .CFG   (CFG),
      .req_t (bb_qr_req_t),
      .vec_t (bb_vec_t),
      .desc_t(bb_desc_t)
  ) u_ingest (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .enable             (enable),
      .settings           (settings),
      .desc_push          (desc_push),
      .desc               (desc),
      .queue_count        (queue_count),
      .time_base          (time_base),
      .cycle_parity       (cycle_parity),
      .prior_wait         (prior_wait),
      .events             (front_events),
      .event_pkt          (front_event_pkt),
      .s_axis_chan_tvalid (s_axis_chan_tvalid),
      .s_axis_chan_tready (s_axis_chan_tready),
      .s_axis_chan_tdata  (s_axis_chan_tdata),
      .s_axis_chan_tuser  (bb_chan_user_t'(s_axis_chan_tuser)),
      .s_axis_chan_tlast  (s_axis_chan_tlast),
      .s_axis_rx_tvalid   (s_axis_rx_tvalid),
      .s_axis_rx_tready   (s_axis_rx_tready),
      .s_axis_rx_tdata    (s_axis_rx_tdata),
      .s_axis_rx_tuser    (bb_rx_user_t'(s_axis_rx_tuser)),
      .s_axis_rx_tlast    (s_axis_rx_tlast),
      .s_axis_prior_tvalid(s_axis_prior_tvalid),
      .s_axis_prior_tready(s_axis_prior_tready),
      .s_axis_prior_tdata (s_axis_prior_tdata),
      .s_axis_prior_tuser (bb_prior_user_t'(s_axis_prior_tuser)),
      .qr_in_valid        (qr_in_valid),
      .qr_in_ready        (qr_in_ready),
      .qr_in_req          (qr_in_req),
      .claim              (claim),
      .claim_bank         (claim_bank),
      .claim_settings     (claim_settings),
      .chan_end           (chan_end),
      .chan_end_bank      (chan_end_bank),
      .chan_end_rows      (chan_end_rows),
      .bank_free          (bank_free),
      .bank_ready         (bank_ready),
      .bank_rows          (bank_rows),
      .bank_settings      (bank_settings),
      .bank_release       (bank_release),
      .bank_data_done     (bank_data_done),
      .read_valid         (read_valid),
      .read_bank          (read_bank),
      .read_addr          (read_addr),
      .vec_valid          (ingest_valid),
      .vec                (ingest_vec)
  );

  // sorted QR
  bb_qr #(
      .CFG  (CFG),
      .req_t(bb_qr_req_t),
      .rsp_t(bb_qr_rsp_t)
  ) u_qr (
      .clk      (clk),
      .rst_n    (rst_n_sync),
      .in_valid (qr_in_valid),
      .in_ready (qr_in_ready),
      .in_req   (qr_in_req),
      .out_valid(qr_out_valid),
      .out_rsp  (qr_out_rsp)
  );

  // channel memory
  logic         memory_valid;
  bb_vec_t      memory_vec;
  bb_chan_row_t memory_row;

  bb_chan_mem #(
      .CFG  (CFG),
      .rsp_t(bb_qr_rsp_t),
      .vec_t(bb_vec_t),
      .row_t(bb_chan_row_t)
  ) u_chan_mem (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .claim         (claim),
      .claim_bank    (claim_bank),
      .claim_settings(claim_settings),
      .chan_end      (chan_end),
      .chan_end_bank (chan_end_bank),
      .chan_end_rows (chan_end_rows),
      .qr_valid      (qr_out_valid),
      .qr_rsp        (qr_out_rsp),
      .bank_data_done(bank_data_done),
      .bank_release  (bank_release),
      .bank_free     (bank_free),
      .bank_ready    (bank_ready),
      .bank_rows     (bank_rows),
      .bank_settings (bank_settings),
      .read_valid    (read_valid),
      .read_bank     (read_bank),
      .read_addr     (read_addr),
      .in_valid      (ingest_valid),
      .in_vec        (ingest_vec),
      .out_valid     (memory_valid),
      .out_vec       (memory_vec),
      .out_row       (memory_row)
  );

  // rotation
  logic         [LANES-1:0] lane_in_valid;
  bb_lane_req_t             lane_req;

  bb_rotation #(
      .CFG  (CFG),
      .vec_t(bb_vec_t),
      .row_t(bb_chan_row_t),
      .req_t(bb_lane_req_t)
  ) u_rotation (
      .clk       (clk),
      .rst_n     (rst_n_sync),
      .in_valid  (memory_valid),
      .in_vec    (memory_vec),
      .in_row    (memory_row),
      .lane_valid(lane_in_valid),
      .lane_req  (lane_req)
  );

  // detection lanes
  // A vector entering lane l arrives in a cycle of parity l, because the
  // front end takes an even number of cycles.
  logic         [LANES-1:0] lane_out_valid;
  bb_lane_rsp_t [LANES-1:0] lane_rsp;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    bb_lane #(
        .CFG  (CFG),
        .req_t(bb_lane_req_t),
        .rsp_t(bb_lane_rsp_t)
    ) u_lane (
        .clk      (clk),
        .rst_n    (rst_n_sync),
        .phase    (cycle_parity ^ 1'(lane)),
        .in_valid (lane_in_valid[lane]),
        .in_req   (lane_req),
        .out_valid(lane_out_valid[lane]),
        .out_rsp  (lane_rsp[lane])
    );
  end

  // output
  bb_llr_user_t m_axis_llr_user;

  bb_output #(
      .CFG   (CFG),
      .rsp_t (bb_lane_rsp_t),
      .user_t(bb_llr_user_t)
  ) u_output (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .lane0_valid      (lane_out_valid[0]),
      .lane0_rsp        (lane_rsp[0]),
      .lane1_valid      (lane_out_valid[1]),
      .lane1_rsp        (lane_rsp[1]),
      .time_base        (time_base),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tuser (m_axis_llr_user),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .overrun_event    (overrun_event),
      .overrun_pkt      (overrun_pkt)
  );

  assign m_axis_llr_tuser = m_axis_llr_user;

`ifndef SYNTHESIS
  // lanes alternate
  a_lane_inputs_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n_sync) !(&lane_in_valid))
  else $error("bb_mimo_top: both lanes fed in one cycle");

  a_lane_outputs_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n_sync) !(&lane_out_valid))
  else $error("bb_mimo_top: both lanes answered in one cycle");

  a_lane_parity :
  assert property (@(posedge clk) disable iff (!rst_n_sync) lane_in_valid[1] |-> cycle_parity)
  else $error("bb_mimo_top: lane 1 fed in an even cycle");

  // nothing accepted in reset (the output checks its own TVALID)
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n_sync |->
                   !(s_axis_chan_tready || s_axis_rx_tready || s_axis_prior_tready || pready))
  else $error("bb_mimo_top: a port is ready in reset");
`endif

endmodule
