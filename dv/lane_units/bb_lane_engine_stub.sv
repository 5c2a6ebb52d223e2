// Stand-in for the K-best engine in the lane unit bench: replays the records and leaf list of a case file
module bb_kbest_engine
  import bb_pkg::*;
#(
    parameter bb_cfg_t CFG = BB_CFG_PRODUCT,
    parameter type req_t = bb_lane_req_t
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     phase,
    input  logic                                     in_valid,
    input  req_t                                     in_req,
    output logic                                     out_valid,
    output bb_surv_t     [     CFG.k-1:0]            out_list,
    output logic         [CFG.levels-1:0]            rec_valid,
    output bb_surv_rec_t [CFG.levels-1:0][CFG.k-1:0] rec
);

  localparam int unsigned LAT = CFG.levels * CFG.level_latency;
  localparam int unsigned WORDS = 27;
  localparam int unsigned MAX_CASES = 1024;
  localparam int unsigned LEAF_WORD = 8;

  logic  [BB_LLR_BITS-1:0] cases     [1 + WORDS * MAX_CASES];
  string                   case_file;

  initial begin
    if (!$value$plusargs("cases=%s", case_file)) begin
      case_file = "dv/tests/cases/lane_llr_traceback.hex";
    end
    $readmemh(case_file, cases);
  end

  // case number of each vector in flight
  logic               line_valid[1:LAT];
  logic [BB_SC_W-1:0] line_case [1:LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 1; d <= LAT; d++) begin
        line_valid[d] <= 1'b0;
        line_case[d]  <= '0;
      end
    end else begin
      line_valid[1] <= in_valid && !phase;
      line_case[1]  <= in_req.meta.subcarrier;
      for (int d = 2; d <= LAT; d++) begin
        line_valid[d] <= line_valid[d-1];
        line_case[d]  <= line_case[d-1];
      end
    end
  end

  always_comb begin
    for (int t = 1; t <= CFG.levels; t++) begin
      int unsigned base;
      base = 1 + WORDS * int'(line_case[t*CFG.level_latency]);
      rec_valid[t-1] = line_valid[t*CFG.level_latency];
      rec[t-1] = rec_valid[t-1] ? cases[base+t-1][$bits(rec[t-1])-1:0] : 'x;
    end
    out_valid = line_valid[LAT];
    for (int i = 0; i < CFG.k; i++) begin
      out_list[i] = out_valid ?
          cases[1+WORDS*int'(line_case[LAT])+LEAF_WORD+i][$bits(bb_surv_t)-1:0] : 'x;
    end
  end

endmodule
