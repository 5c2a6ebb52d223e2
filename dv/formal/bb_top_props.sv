// Vector path properties of the top level, bound into bb_mimo_top
module bb_top_props
  import bb_pkg::*;
#(
    parameter bb_cfg_t CFG = BB_CFG_PRODUCT
) (
    input logic                clk,
    input logic                rst_n,
    input logic                join_valid,
    // flags and timestamps are not compared here
    /* verilator lint_off UNUSEDSIGNAL */
    input bb_rx_user_t         join_user,
    input logic                join_last,
    input logic                arrive_valid,
    input bb_llr_user_t        arrive_user,
    input logic                arrive_last,
    input logic                buffer_empty,
    input logic                symbol_affected,
    input logic                m_axis_llr_tvalid,
    input bb_llr_user_t        m_axis_llr_tuser,
    input logic                m_axis_llr_tlast
    /* verilator lint_on UNUSEDSIGNAL */
);

  // join cycle to the output's arrival stage
  localparam int unsigned DELAY = bb_latency(CFG) - BB_SLICE_LAT;

  // TUSER fields that travel with a vector
  typedef struct packed {
    logic                last;
    logic [BB_PKT_W-1:0] pkt_id;
    logic [BB_SYM_W-1:0] symbol;
    logic [BB_SC_W-1:0]  subcarrier;
  } tag_t;

  tag_t join_tag;
  tag_t arrive_tag;
  tag_t port_tag;

  assign join_tag   = '{last: join_last, pkt_id: join_user.pkt_id, symbol: join_user.symbol,
                        subcarrier: join_user.subcarrier};
  assign arrive_tag = '{last: arrive_last, pkt_id: arrive_user.pkt_id,
                        symbol: arrive_user.symbol, subcarrier: arrive_user.subcarrier};
  assign port_tag   = '{last: m_axis_llr_tlast, pkt_id: m_axis_llr_tuser.pkt_id,
                        symbol: m_axis_llr_tuser.symbol, subcarrier: m_axis_llr_tuser.subcarrier};

  // joins of the last DELAY cycles, cleared by reset with the pipeline
  logic [DELAY:1] joined_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      joined_q <= '0;
    end else begin
      joined_q <= {joined_q[DELAY-1:1], join_valid};
    end
  end

  // expected tag of the vector due at the arrival stage
  logic check;
  tag_t expect_tag;

`ifdef FORMAL
  // The prover follows one vector, picked freely among the joins, which
  // stands for every vector. A delay line of tags would add 4,000 flops.
  localparam int unsigned AGE_W = $clog2(DELAY + 1);

  // the prover drives this undriven choice freely
  /* verilator lint_off UNDRIVEN */
  (* anyseq *) logic pick;
  /* verilator lint_on UNDRIVEN */
  logic             tracking;
  logic [AGE_W-1:0] age;
  tag_t             tracked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      age      <= '0;
    end else if (!tracking) begin
      tracking <= pick && join_valid;
      age      <= AGE_W'(1);
    end else begin
      tracking <= age != AGE_W'(DELAY);
      age      <= age + AGE_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!tracking) begin
      tracked <= join_tag;
    end
  end

  assign check      = tracking && age == AGE_W'(DELAY);
  assign expect_tag = tracked;

`else
  tag_t tag_line[1:DELAY];

  always_ff @(posedge clk) begin
    tag_line[1] <= join_tag;
    for (int stage = 2; stage <= DELAY; stage++) begin
      tag_line[stage] <= tag_line[stage-1];
    end
  end

  assign check      = joined_q[DELAY];
  assign expect_tag = tag_line[DELAY];
`endif

  // Every joined vector reaches the arrival stage of the output exactly
  // DELAY cycles after its join cycle, which is L cycles after its input
  // cycle, and nothing else arrives.
  a_arrival_exact :
  assert property (@(posedge clk) disable iff (!rst_n) arrive_valid == joined_q[DELAY]);

  a_arrival_tag :
  assert property (@(posedge clk) disable iff (!rst_n) !check || arrive_tag == expect_tag);

  // with an empty buffer and no drop earlier in its symbol it is on the port then
  a_port_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n) !check || !buffer_empty || symbol_affected
                   || (m_axis_llr_tvalid && !m_axis_llr_tuser.flags.marker
                   && port_tag == expect_tag));

endmodule
