// Merges two sorted lists and keeps the best entries of the union.
// The first cycle compares every entry with every entry of the other list.
// The second adds each entry's own index to the count of entries of the
// other list ahead of it and moves it to that slot. The x list holds the
// earlier candidates, so it wins ties.
module bb_kbest_merge #(
    parameter int unsigned ITEMS    = 16,
    parameter int unsigned METRIC_W = 21,
    parameter type         item_t   = logic
) (
    input  logic                            clk,
    input  logic  [ITEMS-1:0][METRIC_W-1:0] in_metric_x,
    input  item_t [ITEMS-1:0]               in_item_x,
    input  logic  [ITEMS-1:0][METRIC_W-1:0] in_metric_y,
    input  item_t [ITEMS-1:0]               in_item_y,
    output logic  [ITEMS-1:0][METRIC_W-1:0] out_metric,
    output item_t [ITEMS-1:0]               out_item
);

  localparam int unsigned PosW = $clog2(2 * ITEMS);
  localparam int unsigned ItemW = $bits(item_t);

  // y_ahead[i][j]: y entry j goes before x entry i
  logic [ITEMS-1:0][ITEMS-1:0] y_ahead;

  always_comb begin
    for (int i = 0; i < ITEMS; i++) begin
      for (int j = 0; j < ITEMS; j++) begin
        y_ahead[i][j] = in_metric_y[j] < in_metric_x[i];
      end
    end
  end

  logic  [ITEMS-1:0][   ITEMS-1:0] s1_y_ahead;
  logic  [ITEMS-1:0][METRIC_W-1:0] s1_metric_x;
  logic  [ITEMS-1:0][METRIC_W-1:0] s1_metric_y;
  item_t [ITEMS-1:0]               s1_item_x;
  item_t [ITEMS-1:0]               s1_item_y;

  always_ff @(posedge clk) begin
    s1_y_ahead  <= y_ahead;
    s1_metric_x <= in_metric_x;
    s1_metric_y <= in_metric_y;
    s1_item_x   <= in_item_x;
    s1_item_y   <= in_item_y;
  end

  // slot of every entry in the union
  logic [ITEMS-1:0][PosW-1:0] pos_x;
  logic [ITEMS-1:0][PosW-1:0] pos_y;

  always_comb begin
    for (int i = 0; i < ITEMS; i++) begin
      pos_x[i] = PosW'(i);
      pos_y[i] = PosW'(i);
    end
    for (int i = 0; i < ITEMS; i++) begin
      for (int j = 0; j < ITEMS; j++) begin
        pos_x[i] = pos_x[i] + PosW'(s1_y_ahead[i][j]);
        pos_y[j] = pos_y[j] + PosW'(!s1_y_ahead[i][j]);
      end
    end
  end

  // one-hot select
  logic [ITEMS-1:0][METRIC_W-1:0] pick_metric;
  logic [ITEMS-1:0][ItemW-1:0]    pick_item;

  always_comb begin
    for (int n = 0; n < ITEMS; n++) begin
      pick_metric[n] = '0;
      pick_item[n]   = '0;
      for (int i = 0; i < ITEMS; i++) begin
        logic hit_x;
        logic hit_y;
        hit_x = pos_x[i] == PosW'(n);
        hit_y = pos_y[i] == PosW'(n);
        pick_metric[n] = pick_metric[n] | ({METRIC_W{hit_x}} & s1_metric_x[i])
                                        | ({METRIC_W{hit_y}} & s1_metric_y[i]);
        pick_item[n]   = pick_item[n] | ({ItemW{hit_x}} & s1_item_x[i])
                                      | ({ItemW{hit_y}} & s1_item_y[i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    out_metric <= pick_metric;
    for (int n = 0; n < ITEMS; n++) out_item[n] <= item_t'(pick_item[n]);
  end

`ifndef SYNTHESIS
  // Two lists in order leave merged in order two cycles later. The unit has no
  // reset, so the check follows its inputs and holds from any start state.
  function automatic logic in_order(input logic [ITEMS-1:0][METRIC_W-1:0] metric);
    for (int n = 0; n + 1 < ITEMS; n++) begin
      if (metric[n] > metric[n+1]) return 1'b0;
    end
    return 1'b1;
  endfunction

  logic inputs_known;
  logic inputs_in_order;

  assign inputs_known    = !$isunknown({in_metric_x, in_metric_y});
  assign inputs_in_order = inputs_known && in_order(in_metric_x) && in_order(in_metric_y);

  // a delayed copy instead of a ##2 sequence, as in bb_kbest_expand
  logic [1:0] check_in_order;
  logic [1:0] check_live;

  // started by an initial block, so kept out of the always_ff
  initial check_live = '0;
  always @(posedge clk) check_live <= {check_live[0], 1'b1};

  always_ff @(posedge clk) begin
    check_in_order <= {check_in_order[0], inputs_in_order};
  end

  for (genvar n = 0; n + 1 < ITEMS; n++) begin : g_sorted
    assert property (@(posedge clk) check_live[1] && check_in_order[1]
                     |-> out_metric[n] <= out_metric[n+1])
    else $error("merge output out of order at %0d", n);
  end
`endif

endmodule
