// Rotation bench: random and extreme rows and vectors against plain integer arithmetic
module bb_rotation_tb;

  import bb_pkg::*;
  import bb_front_tb_pkg::*;

  localparam int unsigned VECTORS = 6000;
  localparam int unsigned ANT = BB_ANTENNAS;

  logic               clk;
  logic               rst_n;
  logic               in_valid;
  bb_vec_t            in_vec;
  bb_chan_row_t       in_row;
  logic         [1:0] lane_valid;
  bb_lane_req_t       lane_req;

  bb_rotation u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_vec    (in_vec),
      .in_row    (in_row),
      .lane_valid(lane_valid),
      .lane_req  (lane_req)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  typedef struct {
    bb_vec_t      vec;
    bb_chan_row_t row;
    int           edge_in;
  } sent_t;

  sent_t sent[$];
  int    errors = 0;
  int    checked = 0;
  int    saturated = 0;
  int    seed = 1;
  int    edges = 0;

  always @(posedge clk) edges <= edges + 1;

  // one sample part in the mode of the case
  function automatic logic [15:0] draw_part(input int mode);
    case (mode)
      0: return 16'($urandom);
      1: return ($urandom_range(0, 1) != 0) ? 16'h8000 : 16'h7fff;
      2: return 16'($signed(10'($urandom)));
      default: return ($urandom_range(0, 3) == 0) ? 16'h8000 : 16'($urandom);
    endcase
  endfunction

  // y of a stream whose z lands within three of a rounding or saturation edge
  // of t, with Q^H row (32767, 1, 1, ...) and all parts real
  function automatic void edge_case(input int present, output logic [ANT-1:0][31:0] y,
                                    output logic [ANT-1:0][31:0] qh);
    longint target    [2];
    longint first;
    longint rest;
    int     edge_kind;
    y  = '0;
    qh = '0;
    for (int part = 0; part < 2; part++) begin
      edge_kind = $urandom_range(0, 2);
      case (edge_kind)
        0: target[part] = (longint'(1) <<< 30) - (longint'(1) <<< 14);
        1: target[part] = -(longint'(1) <<< 30) - (longint'(1) <<< 14);
        default: target[part] = longint'($signed(16'($urandom))) * 32768 + 16384;
      endcase
      target[part] += longint'($urandom_range(0, 6)) - 3;
      first = target[part] / 32767;
      if (first > 32767) first = 32767;
      if (first < -32768) first = -32768;
      y[0][16*part+:16] = 16'(first);
      rest = target[part] - first * 32767;
      for (int i = 1; i < present; i++) begin
        longint chunk;
        chunk = (rest > 32767) ? 32767 : (rest < -32768) ? -32768 : rest;
        y[i][16*part+:16] = 16'(chunk);
        rest -= chunk;
      end
    end
    qh[0] = 32'd32767;
    for (int i = 1; i < present; i++) qh[i] = 32'd1;
  endfunction

  function automatic void draw(output bb_vec_t vec, output bb_chan_row_t row);
    int mode;
    int present;
    mode = $urandom_range(0, 4);
    present = ($urandom_range(0, 1) != 0) ? 4 : 8;
    vec = '0;
    row = '0;
    for (int i = 0; i < BB_LLR_BITS / 32; i++) vec.prior[32*i+:32] = $urandom;
    vec.meta.subcarrier = BB_SC_W'($urandom);
    vec.meta.symbol = BB_SYM_W'($urandom);
    vec.meta.pkt_id = BB_PKT_W'($urandom);
    vec.meta.last = 1'($urandom);
    vec.settings = bb_settings_t'($urandom);
    vec.n_streams = 3'($urandom_range(1, 4));
    vec.g = 16'($urandom);
    vec.g_exp = BB_G_EXP_W'($urandom);
    vec.lane = 1'($urandom);
    vec.read_en = 1'b1;
    vec.bank = 1'($urandom);
    for (int i = 0; i < present; i++) begin
      vec.y[i] = {draw_part(mode), draw_part(mode)};
    end
    for (int k = 0; k < BB_STREAMS; k++) begin
      row.mods[k] = BB_MOD_W'($urandom_range(0, 7));
      row.perm[k] = 2'($urandom);
      row.r_diag[k] = BB_R_W'($urandom);
      row.zero_diag[k] = 1'($urandom);
      for (int i = 0; i < present; i++) begin
        row.qh[k][i] = {draw_part(mode), draw_part(mode)};
      end
    end
    if (mode == 4) begin
      logic [ANT-1:0][31:0] qh;
      edge_case(present, vec.y, qh);
      for (int k = 0; k < BB_STREAMS; k++) row.qh[k] = qh;
    end
    for (int p = 0; p < BB_OFFDIAG; p++) row.r_off[p] = (2 * BB_R_W)'({$urandom, $urandom});
  endfunction

  // stimulus
  initial begin
    void'($value$plusargs("SEED=%d", seed));
    process::self().srandom(seed);
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_vec = '0;
    in_row = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int n = 0; n < VECTORS; n++) begin
      @(negedge clk);
      if ($urandom_range(0, 7) == 0) begin
        in_valid = 1'b0;
        in_vec   = '0;
        in_row   = '0;
        n--;
        continue;
      end
      draw(in_vec, in_row);
      in_valid = 1'b1;
      sent.push_back('{in_vec, in_row, edges + 1});
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (BB_ROT_LAT + 4) @(negedge clk);
    if (sent.size() != 0) begin
      $error("%0d vectors never left", sent.size());
      errors++;
    end
    if (checked != VECTORS) begin
      $error("checked %0d of %0d vectors", checked, VECTORS);
      errors++;
    end
    if (saturated == 0) begin
      $error("no vector saturated y~");
      errors++;
    end
    if (errors != 0) $fatal(1, "bb_rotation_tb: %0d errors", errors);
    $display("bb_rotation_tb: PASS, %0d vectors, %0d saturated y~ words", checked, saturated);
    $finish;
  end

  // check
  always @(negedge clk) begin
    if (rst_n && lane_valid != 0) begin
      sent_t                             exp;
      logic  [BB_ROWS-1:0][BB_RES_W-1:0] ytil;
      if (sent.size() == 0) begin
        $error("lane request with nothing sent");
        errors++;
      end else begin
        exp  = sent.pop_front();
        ytil = expect_ytil(exp.row, exp.vec.y, exp.vec.g, exp.vec.g_exp, exp.vec.n_streams);
        checked++;
        for (int r = 0; r < BB_ROWS; r++) begin
          if (ytil[r] == {1'b0, {(BB_RES_W - 1) {1'b1}}} || ytil[r] == {1'b1, {(BB_RES_W - 1) {1'b0}}})
            saturated++;
        end
        if (lane_req.ytil != ytil) begin
          $error("vector %0d: ytil %h, expected %h", checked, lane_req.ytil, ytil);
          errors++;
        end
        if (edges + 1 - exp.edge_in != BB_ROT_LAT) begin
          $error("vector %0d: latency %0d, expected %0d", checked, edges + 1 - exp.edge_in,
                 BB_ROT_LAT);
          errors++;
        end
        if (lane_valid != (exp.vec.lane ? 2'b10 : 2'b01)) begin
          $error("vector %0d: lane %b, expected lane %0d", checked, lane_valid, exp.vec.lane);
          errors++;
        end
        if (lane_req.r_diag != exp.row.r_diag || lane_req.r_off != exp.row.r_off ||
            lane_req.mods != exp.row.mods || lane_req.perm != exp.row.perm ||
            lane_req.zero_diag != exp.row.zero_diag || lane_req.n_streams != exp.vec.n_streams ||
            lane_req.prior != exp.vec.prior || lane_req.settings != exp.vec.settings ||
            lane_req.meta != exp.vec.meta) begin
          $error("vector %0d: side fields differ", checked);
          errors++;
        end
        if (lane_req.level_prior != expect_level_prior(exp.row, exp.vec.prior)) begin
          $error("vector %0d: level prior differs", checked);
          errors++;
        end
      end
    end
  end

endmodule
