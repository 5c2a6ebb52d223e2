// Sorts a group of candidates by rank and keeps the best ones.
// The first cycle compares every pair, the earlier entry winning a tie, and
// the second counts each entry's rank and moves it to that output slot
// through a one-hot select.
module bb_kbest_rank #(
    parameter int unsigned ITEMS    = 32,
    parameter int unsigned KEEP     = 16,
    parameter int unsigned METRIC_W = 21,
    parameter type         item_t   = logic
) (
    input  logic                            clk,
    input  logic  [ITEMS-1:0][METRIC_W-1:0] in_metric,
    input  item_t [ITEMS-1:0]               in_item,
    output logic  [ KEEP-1:0][METRIC_W-1:0] out_metric,
    output item_t [ KEEP-1:0]               out_item
);

  localparam int unsigned RankW = $clog2(ITEMS);
  localparam int unsigned ItemW = $bits(item_t);

  // pairwise order, precede[j][i] for j < i: entry j goes before entry i
  logic [ITEMS-1:0][ITEMS-1:0] precede;

  always_comb begin
    precede = '0;
    for (int i = 1; i < ITEMS; i++) begin
      for (int j = 0; j < i; j++) begin
        precede[j][i] = in_metric[j] <= in_metric[i];
      end
    end
  end

  logic [ITEMS-1:0][ITEMS-1:0] s1_precede;
  logic [ITEMS-1:0][METRIC_W-1:0] s1_metric;
  item_t [ITEMS-1:0] s1_item;

  always_ff @(posedge clk) begin
    s1_precede <= precede;
    s1_metric  <= in_metric;
    s1_item    <= in_item;
  end

  // rank count
  logic [ITEMS-1:0][RankW-1:0] rank;

  always_comb begin
    for (int i = 0; i < ITEMS; i++) begin
      rank[i] = '0;
      for (int j = 0; j < ITEMS; j++) begin
        if (j < i) rank[i] = rank[i] + RankW'(s1_precede[j][i]);
        if (j > i) rank[i] = rank[i] + RankW'(!s1_precede[i][j]);
      end
    end
  end

  // one-hot select
  logic  [KEEP-1:0][METRIC_W-1:0] pick_metric;
  logic  [KEEP-1:0][ItemW-1:0]    pick_item;

  always_comb begin
    for (int n = 0; n < KEEP; n++) begin
      pick_metric[n] = '0;
      pick_item[n]   = '0;
      for (int i = 0; i < ITEMS; i++) begin
        logic hit;
        hit            = rank[i] == RankW'(n);
        pick_metric[n] = pick_metric[n] | ({METRIC_W{hit}} & s1_metric[i]);
        pick_item[n]   = pick_item[n] | ({ItemW{hit}} & s1_item[i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    out_metric <= pick_metric;
    for (int n = 0; n < KEEP; n++) out_item[n] <= item_t'(pick_item[n]);
  end

`ifndef SYNTHESIS
  // Any input leaves in order two cycles later. The unit has no reset, so the
  // check follows the input and holds from any start state. As in
  // bb_kbest_expand, a delayed copy stands in for a ##2 sequence.
  logic [1:0] check_known;
  logic [1:0] check_live;

  // started by an initial block, so kept out of the always_ff
  initial check_live = '0;
  always @(posedge clk) check_live <= {check_live[0], 1'b1};

  always_ff @(posedge clk) begin
    check_known <= {check_known[0], !$isunknown(in_metric)};
  end

  for (genvar n = 0; n + 1 < KEEP; n++) begin : g_sorted
    assert property (@(posedge clk) check_live[1] && check_known[1]
                     |-> out_metric[n] <= out_metric[n+1])
    else $error("rank output out of order at %0d", n);
  end
`endif

endmodule
