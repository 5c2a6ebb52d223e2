// Column order and working matrix.
//
// Every present column gets its rank from six pairwise key compares, lower
// column first on a tie. Absent columns keep their own index and are zero in
// the working matrix. In MMSE mode the D row of sorted position k is placed
// at row n_rx + k, below the antenna rows. The matrix leaves as two
// half-matrices: the sorted H columns and the first Q^H columns on the lead
// cycle, and the other Q^H columns on the trail. The Q^H side starts as the
// identity on the present antenna rows.
module bb_qr_sort
  import bb_pkg::*;
  import bb_qr_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  qr_a_mat_t               in_a,
    input  qr_norm_t  [QR_COLS-1:0] in_norm,
    input  logic      [QR_COLS-1:0] in_zero,
    input  qr_meta_t                in_meta,
    output logic                    out_lead,
    output logic                    out_trail,
    output qr_half_t                out_data,
    output qr_side_t                out_side
);

  typedef logic [QR_RANK_W-1:0] rank_t;

  logic                    valid_q;
  logic                    lead_q;
  logic                    trail_q;
  logic      [QR_COLS-1:0] present_q;
  rank_t     [QR_COLS-1:0] rank_q;
  logic      [QR_COLS-1:0] zero_q;
  qr_a_mat_t               a_q;
  qr_meta_t                meta_q;
  qr_half_t                data_q;
  qr_side_t                side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      lead_q  <= 1'b0;
      trail_q <= 1'b0;
    end else begin
      valid_q <= in_valid;
      lead_q  <= valid_q;
      trail_q <= lead_q;
    end
  end

  // stage 1: pairwise compares and ranks
  logic  [QR_COLS-1:0]              present;
  logic  [QR_COLS-1:0][QR_COLS-1:0] ahead;  // ahead[i][j]: column i sorts ahead of column j
  rank_t [QR_COLS-1:0]              rank;

  always_comb begin
    logic less;
    logic equal;
    for (int j = 0; j < QR_COLS; j++) begin
      present[j] = 3'(j) < in_meta.n_streams;
    end
    for (int i = 0; i < QR_COLS; i++) begin
      for (int j = 0; j < QR_COLS; j++) begin
        less  = (in_norm[i].hi < in_norm[j].hi)
              || (in_norm[i].hi == in_norm[j].hi && in_norm[i].lo < in_norm[j].lo);
        equal = in_norm[i] == in_norm[j];
        ahead[i][j] = (i != j) && present[i] && (less || (equal && i < j));
      end
    end
    for (int j = 0; j < QR_COLS; j++) begin
      rank[j] = rank_t'(j);
      if (present[j]) begin
        rank[j] = '0;
        for (int i = 0; i < QR_COLS; i++) begin
          rank[j] = rank[j] + rank_t'(ahead[i][j]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      present_q <= present;
      rank_q    <= rank;
      zero_q    <= in_zero;
      a_q       <= in_a;
      meta_q    <= in_meta;
    end
  end

  // stage 2: permute into the working matrix
  // The antenna rows at or above n_rx are zero, so a D row simply replaces
  // its row's entry.
  qr_half_t              sorted;
  qr_side_t              side;
  logic     [QR_D_W-1:0] d      [QR_COLS];

  always_comb begin
    logic [QR_COLS-1:0] select;
    sorted         = '0;
    side.mmse      = meta_q.mmse;
    side.rows      = qr_present_rows(meta_q.n_rx, meta_q.n_streams, meta_q.mmse);
    side.n_streams = meta_q.n_streams;
    side.bank      = meta_q.bank;
    side.addr      = meta_q.addr;
    for (int k = 0; k < QR_COLS; k++) begin
      side.perm[k]      = 2'(k);
      side.mods[k]      = '0;
      side.zero_norm[k] = 1'b0;
      d[k]              = '0;
      for (int j = 0; j < QR_COLS; j++) begin
        select[j] = present_q[j] && rank_q[j] == rank_t'(k);
      end
      for (int j = 0; j < QR_COLS; j++) begin
        if (select[j]) begin
          side.perm[k]      = 2'(j);
          side.mods[k]      = meta_q.mods[j];
          side.zero_norm[k] = zero_q[j];
          d[k]              = meta_q.mmse ? qr_mmse_d(meta_q.mods[j]) : '0;
          for (int i = 0; i < QR_ANTENNAS; i++) begin
            sorted[i][k].re = qr_word_t'(a_q[i][j].re) <<< QR_GUARD;
            sorted[i][k].im = qr_word_t'(a_q[i][j].im) <<< QR_GUARD;
          end
        end
      end
      if (meta_q.n_rx == BB_NRX_8) begin
        sorted[QR_ANTENNAS+k][k].re = qr_word_t'(d[k]);
      end else begin
        sorted[QR_MIN_RX+k][k].re = qr_word_t'(d[k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    data_q <= valid_q ? sorted | qr_identity(1'b0, meta_q.n_rx) : qr_identity(1'b1, meta_q.n_rx);
    if (valid_q) side_q <= side;
  end

  assign out_lead  = lead_q;
  assign out_trail = trail_q;
  assign out_data  = data_q;
  assign out_side  = side_q;

`ifndef SYNTHESIS
  // n_rx is one of the two antenna counts
  a_rx_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_q |-> meta_q.n_rx == BB_NRX_4 || meta_q.n_rx == BB_NRX_8);

  // rows at or above the present ones enter as zeros
  for (genvar row = 0; row < QR_ROWS; row++) begin : g_absent
    a_absent_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_q && !side.rows[row] |-> sorted[row] == '0);
  end

  // every sorted position below n_streams holds exactly one column
  for (genvar k = 0; k < QR_COLS; k++) begin : g_assert
    logic [QR_COLS-1:0] owners;

    always_comb begin
      for (int j = 0; j < QR_COLS; j++) begin
        owners[j] = present_q[j] && rank_q[j] == rank_t'(k);
      end
    end

    a_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) valid_q |-> $onehot0(
        owners
    ) && ($onehot(
        owners
    ) || 3'(k) >= meta_q.n_streams));
  end
`endif

endmodule
