// LLR output with skid buffer and overrun markers
//
// Lane responses pass two delay stages, where the timestamp is formed, and
// reach the arrival stage three cycles after the lane. An arrival is shown at
// once when the buffer is empty, otherwise it is queued behind two head
// registers and a 65-slot RAM that is read one beat ahead. The drop decision
// counts every held beat, the presented one included, less a beat accepted in
// the same cycle, and the newest marker is extended in whichever place it sits.
module bb_output
  import bb_pkg::*;
#(
    parameter bb_cfg_t CFG = BB_CFG_PRODUCT,
    parameter type rsp_t = bb_lane_rsp_t,
    parameter type user_t = bb_llr_user_t
) (
    input  logic                    clk,
    // the assertions use rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    lane0_valid,
    input  rsp_t                    lane0_rsp,
    input  logic                    lane1_valid,
    input  rsp_t                    lane1_rsp,
    input  logic  [  BB_TIME_W-1:0] time_base,
    output logic                    m_axis_llr_tvalid,
    input  logic                    m_axis_llr_tready,
    output logic  [BB_LLR_BITS-1:0] m_axis_llr_tdata,
    output user_t                   m_axis_llr_tuser,
    output logic                    m_axis_llr_tlast,
    output logic                    overrun_event,
    output logic  [   BB_PKT_W-1:0] overrun_pkt
);

  localparam int unsigned SLOTS = CFG.skid_depth + 1;
  localparam int unsigned DATA_LIMIT = SLOTS - 2;
  localparam int unsigned OCC_W = $clog2(SLOTS + 1);
  localparam int unsigned ADDR_W = $clog2(SLOTS);
  localparam int unsigned HALF_W = BB_TIME_W / 2;
  localparam int unsigned COUNT_W = 32;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(SLOTS - 1);

  typedef struct packed {
    logic [BB_LLR_BITS-1:0] data;
    user_t                  user;
    logic                   last;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  typedef struct packed {
    logic [COUNT_W-1:0]   count;
    logic [BB_PKT_W-1:0]  first_pkt;
    logic [BB_SYM_W-1:0]  first_symbol;
    logic [BB_PKT_W-1:0]  last_pkt;
    logic [BB_SYM_W-1:0]  last_symbol;
    logic [BB_TIME_W-1:0] timestamp;
  } marker_state_t;

  function automatic entry_t marker_entry(input marker_state_t state);
    entry_t     entry;
    bb_marker_t payload;
    payload                 = '0;
    payload.count           = state.count;
    payload.first_pkt       = state.first_pkt;
    payload.first_symbol    = state.first_symbol;
    payload.last_pkt        = state.last_pkt;
    payload.last_symbol     = state.last_symbol;
    entry                   = '0;
    entry.data              = BB_LLR_BITS'(payload);
    entry.user.timestamp    = state.timestamp;
    entry.user.flags.marker = 1'b1;
    entry.user.pkt_id       = state.last_pkt;
    entry.user.symbol       = state.last_symbol;
    entry.last              = 1'b1;
    return entry;
  endfunction

  // stage 1: merge lanes
  logic s1_valid;
  rsp_t s1_rsp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= lane0_valid || lane1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lane0_valid || lane1_valid) begin
      s1_rsp <= lane1_valid ? lane1_rsp : lane0_rsp;
    end
  end

  // stage 2: timestamp low half
  // The timestamp is the time base of the stage 1 cycle less the fixed delay
  // from the input beat to that cycle. The subtraction is split in halves to
  // keep one 32-bit carry chain per stage.
  logic              s2_valid;
  rsp_t              s2_rsp;
  logic [HALF_W-1:0] s2_time_hi;
  logic [HALF_W-1:0] s2_stamp_lo;
  logic              s2_borrow;
  logic [  HALF_W:0] stamp_lo_diff;

  assign stamp_lo_diff = {1'b0, time_base[HALF_W-1:0]} - (HALF_W + 1)'(bb_ts_delay(CFG));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_rsp      <= s1_rsp;
      s2_time_hi  <= time_base[BB_TIME_W-1:HALF_W];
      s2_stamp_lo <= stamp_lo_diff[HALF_W-1:0];
      s2_borrow   <= stamp_lo_diff[HALF_W];
    end
  end

  // timestamp high half, beat layout
  entry_t s2_entry;

  always_comb begin
    s2_entry                     = '0;
    s2_entry.data                = s2_rsp.llr;
    s2_entry.user.timestamp      = {s2_time_hi - HALF_W'(s2_borrow), s2_stamp_lo};
    s2_entry.user.flags          = s2_rsp.meta.flags;
    s2_entry.user.flags.marker   = 1'b0;
    s2_entry.user.flags.reserved = '0;
    s2_entry.user.pkt_id         = s2_rsp.meta.pkt_id;
    s2_entry.user.symbol         = s2_rsp.meta.symbol;
    s2_entry.user.subcarrier     = s2_rsp.meta.subcarrier;
    s2_entry.last                = s2_rsp.meta.last;
  end

  // arrival stage
  logic   s3_valid;
  entry_t s3_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_entry <= s2_entry;
    end
  end

  // buffer state
  logic                         head0_valid;
  logic                         head1_valid;
  entry_t                       head0;
  entry_t                       head1;
  logic          [   OCC_W-1:0] occupancy;
  logic          [   OCC_W-1:0] ram_count;
  logic          [  ADDR_W-1:0] write_addr;
  logic          [  ADDR_W-1:0] read_addr;
  logic          [  ADDR_W-1:0] tail_addr;
  logic                         read_pending;
  logic                         newest_marker;
  logic                         affected;
  logic          [ COUNT_W-1:0] symbol_drops;
  logic          [BB_PKT_W-1:0] symbol_first_pkt;
  logic          [BB_SYM_W-1:0] symbol_first_symbol;
  marker_state_t                marker;

  entry_t                       ram_rd_data;

  // acceptance and drop decision
  logic                         pop;
  logic          [   OCC_W-1:0] held;
  logic                         drop;
  logic                         keep;
  logic                         bypass;
  logic                         append_data;
  logic                         marker_due;
  logic                         tail_in_ram;
  logic                         tail_landing;
  logic                         tail_in_head1;
  logic                         extend;
  logic                         new_marker;
  logic                         append;
  marker_state_t                marker_next;
  entry_t                       marker_word;
  entry_t                       append_word;

  assign pop = head0_valid && m_axis_llr_tready;
  assign held = occupancy - OCC_W'(pop);
  assign drop = s3_valid && (affected || (held > OCC_W'(DATA_LIMIT)));
  assign keep = s3_valid && !drop;
  // An empty buffer has no head to pop, so the bypass leaves TREADY out and
  // TVALID has no path from it.
  assign bypass = s3_valid && !affected && (occupancy == '0);
  assign append_data = keep && !(bypass && m_axis_llr_tready);
  assign marker_due = drop && s3_entry.last;

  // Where the newest beat sits. The presented head is never extended.
  assign tail_in_ram = ram_count != '0;
  assign tail_landing = (ram_count == '0) && read_pending;
  assign tail_in_head1 = (ram_count == '0) && !read_pending && head1_valid;
  assign extend = marker_due && newest_marker && (tail_in_ram || tail_landing || tail_in_head1);
  assign new_marker = marker_due && !extend;
  assign append = append_data || new_marker;

  // Drop counts saturate at 2^32 - 1: the carry out of a sum forces all ones.
  function automatic logic [COUNT_W-1:0] saturate(input logic [COUNT_W:0] sum);
    return sum[COUNT_W-1:0] | {COUNT_W{sum[COUNT_W]}};
  endfunction

  logic [COUNT_W:0] symbol_total;
  logic [COUNT_W:0] extended_total;

  assign symbol_total   = {1'b0, symbol_drops} + (COUNT_W + 1)'(1);
  assign extended_total = {1'b0, marker.count} + {1'b0, symbol_drops} + (COUNT_W + 1)'(1);

  always_comb begin
    marker_next = marker;
    if (new_marker) begin
      marker_next.count        = saturate(symbol_total);
      marker_next.first_pkt    = affected ? symbol_first_pkt : s3_entry.user.pkt_id;
      marker_next.first_symbol = affected ? symbol_first_symbol : s3_entry.user.symbol;
    end else if (extend) begin
      marker_next.count = saturate(extended_total);
    end
    if (marker_due) begin
      marker_next.last_pkt    = s3_entry.user.pkt_id;
      marker_next.last_symbol = s3_entry.user.symbol;
      marker_next.timestamp   = s3_entry.user.timestamp;
    end
  end

  assign marker_word = marker_entry(marker_next);
  assign append_word = new_marker ? marker_word : s3_entry;

  // head registers and RAM routing
  logic   [1:0] kept;
  logic         to_heads;
  logic         to_ram;
  logic         read_issue;
  logic         land_is_marker;
  entry_t       land_word;
  entry_t       head1_now;
  entry_t       kept0;
  entry_t       head0_next;
  entry_t       head1_next;
  logic   [1:0] head_count_next;

  assign kept = 2'(head0_valid) + 2'(head1_valid) - 2'(pop);
  assign to_heads = append && (ram_count == '0) && ((kept + 2'(read_pending)) <= 2'd1);
  assign to_ram = append && !to_heads;
  assign read_issue = (ram_count != '0) && ((kept + 2'(read_pending)) <= 2'd1);

  // A marker read from the RAM may predate its last extension, so the newest
  // marker always lands with the current marker state.
  assign land_is_marker = tail_landing && newest_marker;
  assign land_word = land_is_marker ? marker_word : ram_rd_data;
  assign head1_now = (extend && tail_in_head1) ? marker_word : head1;
  assign kept0 = pop ? head1_now : head0;

  always_comb begin
    head0_next = kept0;
    head1_next = head1_now;
    case (kept)
      2'd0: begin
        head0_next = read_pending ? land_word : append_word;
        head1_next = append_word;
      end
      2'd1: head1_next = read_pending ? land_word : append_word;
      default: ;
    endcase
  end

  assign head_count_next = kept + 2'(read_pending) + 2'(to_heads);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head0_valid <= 1'b0;
      head1_valid <= 1'b0;
    end else begin
      head0_valid <= head_count_next >= 2'd1;
      head1_valid <= head_count_next >= 2'd2;
    end
  end

  always_ff @(posedge clk) begin
    head0 <= head0_next;
    head1 <= head1_next;
  end

  bb_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(SLOTS)
  ) u_skid_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (to_ram || (extend && tail_in_ram)),
      .wr_addr(to_ram ? write_addr : tail_addr),
      .wr_data(to_ram ? append_word : marker_word),
      .rd_en  (read_issue),
      .rd_addr(read_addr),
      .rd_data(ram_rd_data)
  );

  // counters and pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy     <= '0;
      ram_count     <= '0;
      write_addr    <= '0;
      read_addr     <= '0;
      tail_addr     <= '0;
      read_pending  <= 1'b0;
      newest_marker <= 1'b0;
    end else begin
      occupancy    <= held + OCC_W'(append);
      ram_count    <= ram_count + OCC_W'(to_ram) - OCC_W'(read_issue);
      read_pending <= read_issue;
      if (to_ram) begin
        tail_addr  <= write_addr;
        write_addr <= (write_addr == LAST_ADDR) ? '0 : write_addr + ADDR_W'(1);
      end
      if (read_issue) begin
        read_addr <= (read_addr == LAST_ADDR) ? '0 : read_addr + ADDR_W'(1);
      end
      if (new_marker) begin
        newest_marker <= 1'b1;
      end else if (append_data) begin
        newest_marker <= 1'b0;
      end
    end
  end

  // drop span of the current symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      affected     <= 1'b0;
      symbol_drops <= '0;
    end else if (drop) begin
      affected     <= !s3_entry.last;
      symbol_drops <= s3_entry.last ? '0 : saturate(symbol_total);
    end
  end

  always_ff @(posedge clk) begin
    if (drop && !affected) begin
      symbol_first_pkt    <= s3_entry.user.pkt_id;
      symbol_first_symbol <= s3_entry.user.symbol;
    end
    if (marker_due) begin
      marker <= marker_next;
    end
  end

  // overrun report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overrun_event <= 1'b0;
      overrun_pkt   <= '0;
    end else begin
      overrun_event <= drop;
      if (drop) begin
        overrun_pkt <= s3_entry.user.pkt_id;
      end
    end
  end

  // stream out
  // TLAST is gated by TVALID, so it is known from the first cycle after reset
  // while the buffer and the bypass stage still hold unwritten data.
  entry_t presented;

  assign presented         = head0_valid ? head0 : s3_entry;
  assign m_axis_llr_tvalid = head0_valid || bypass;
  assign m_axis_llr_tdata  = presented.data;
  assign m_axis_llr_tuser  = presented.user;
  assign m_axis_llr_tlast  = m_axis_llr_tvalid && presented.last;

`ifndef SYNTHESIS
  a_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) !(lane0_valid && lane1_valid));
  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_llr_tvalid && !m_axis_llr_tready |=> m_axis_llr_tvalid
                   && $stable(
      m_axis_llr_tdata
  ) && $stable(
      m_axis_llr_tuser
  ) && $stable(
      m_axis_llr_tlast
  ));
  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= OCC_W'(SLOTS));
  a_occupancy_parts :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy == OCC_W'(head0_valid)
                   + OCC_W'(head1_valid) + OCC_W'(read_pending) + ram_count);
  a_head_first :
  assert property (@(posedge clk) disable iff (!rst_n) !head0_valid |-> occupancy == '0);
  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) append_data |-> held <= OCC_W'(DATA_LIMIT));
  a_marker_room :
  assert property (@(posedge clk) disable iff (!rst_n) new_marker |-> held < OCC_W'(SLOTS));
  a_marker_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_llr_tvalid && m_axis_llr_tuser.flags.marker |-> m_axis_llr_tlast);
  // Reset clears TVALID at once. A simulation that starts in reset clears the
  // registers only at the first clock edge, so the second check starts one
  // edge into the reset and the first covers a reset that falls later.
  a_no_valid_at_reset :
  assert property (@(posedge clk) $fell(rst_n) |-> !m_axis_llr_tvalid);
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> rst_n || !m_axis_llr_tvalid);
`endif

endmodule
