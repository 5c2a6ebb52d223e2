// RAM wrapper bench: flop and macro mappings against a reference array
module bb_ram_tb;

  localparam int unsigned OPS = 20000;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  int unsigned errors = 0;
  int unsigned reads = 0;

  // one-port, flops and two macro rows
  localparam int unsigned P_SMALL_W = 24;
  localparam int unsigned P_SMALL_D = 48;
  localparam int unsigned P_BIG_W = 50;
  localparam int unsigned P_BIG_D = 4096;

  // channel-memory rows with column registers, at the reduced and the
  // product depth: 64x256 macros with a padded last column, and two rows of
  // 2048x39 macros
  localparam int unsigned C_W = $bits(bb_pkg::bb_chan_row_t);
  localparam int unsigned C_SHORT_D = bb_pkg::BB_CFG_REDUCED.subcarriers;
  localparam int unsigned C_LONG_D = bb_pkg::BB_CFG_PRODUCT.subcarriers;

  // one read and one write port, flops and two macro rows
  localparam int unsigned T_SMALL_W = 40;
  localparam int unsigned T_SMALL_D = 20;
  localparam int unsigned T_BIG_W = 70;
  localparam int unsigned T_BIG_D = 200;

  logic                         ps_en;
  logic                         ps_we;
  logic [$clog2(P_SMALL_D)-1:0] ps_addr;
  logic [        P_SMALL_W-1:0] ps_wdata;
  logic [        P_SMALL_W-1:0] ps_rdata;

  logic                       pb_en;
  logic                       pb_we;
  logic [$clog2(P_BIG_D)-1:0] pb_addr;
  logic [        P_BIG_W-1:0] pb_wdata;
  logic [        P_BIG_W-1:0] pb_rdata;
  logic [        P_BIG_W-1:0] pc_rdata;

  logic                         cs_en;
  logic                         cs_we;
  logic [$clog2(C_SHORT_D)-1:0] cs_addr;
  logic [              C_W-1:0] cs_wdata;
  logic [              C_W-1:0] cs_rdata;

  logic                        cl_en;
  logic                        cl_we;
  logic [$clog2(C_LONG_D)-1:0] cl_addr;
  logic [             C_W-1:0] cl_wdata;
  logic [             C_W-1:0] cl_rdata;

  logic                         ts_wr_en;
  logic [$clog2(T_SMALL_D)-1:0] ts_wr_addr;
  logic [        T_SMALL_W-1:0] ts_wr_data;
  logic                         ts_rd_en;
  logic [$clog2(T_SMALL_D)-1:0] ts_rd_addr;
  logic [        T_SMALL_W-1:0] ts_rd_data;

  logic                       tb_wr_en;
  logic [$clog2(T_BIG_D)-1:0] tb_wr_addr;
  logic [        T_BIG_W-1:0] tb_wr_data;
  logic                       tb_rd_en;
  logic [$clog2(T_BIG_D)-1:0] tb_rd_addr;
  logic [        T_BIG_W-1:0] tb_rd_data;

  bb_ram_1p #(
      .WIDTH(P_SMALL_W),
      .DEPTH(P_SMALL_D)
  ) u_one_port_flops (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ps_en),
      .we   (ps_we),
      .addr (ps_addr),
      .wdata(ps_wdata),
      .rdata(ps_rdata)
  );

  bb_ram_1p #(
      .WIDTH(P_BIG_W),
      .DEPTH(P_BIG_D)
  ) u_one_port_macros (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pb_en),
      .we   (pb_we),
      .addr (pb_addr),
      .wdata(pb_wdata),
      .rdata(pb_rdata)
  );

  // the same array with column registers, on the same requests; wdata is
  // still held in the cycle after the request, when these macros write
  bb_ram_1p #(
      .WIDTH      (P_BIG_W),
      .DEPTH      (P_BIG_D),
      .COLUMN_REGS(1'b1)
  ) u_one_port_columns (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pb_en),
      .we   (pb_we),
      .addr (pb_addr),
      .wdata(pb_wdata),
      .rdata(pc_rdata)
  );

  bb_ram_1p #(
      .WIDTH      (C_W),
      .DEPTH      (C_SHORT_D),
      .COLUMN_REGS(1'b1)
  ) u_chan_rows_short (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (cs_en),
      .we   (cs_we),
      .addr (cs_addr),
      .wdata(cs_wdata),
      .rdata(cs_rdata)
  );

  bb_ram_1p #(
      .WIDTH      (C_W),
      .DEPTH      (C_LONG_D),
      .COLUMN_REGS(1'b1)
  ) u_chan_rows_long (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (cl_en),
      .we   (cl_we),
      .addr (cl_addr),
      .wdata(cl_wdata),
      .rdata(cl_rdata)
  );

  bb_ram_1r1w #(
      .WIDTH(T_SMALL_W),
      .DEPTH(T_SMALL_D)
  ) u_two_port_flops (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ts_wr_en),
      .wr_addr(ts_wr_addr),
      .wr_data(ts_wr_data),
      .rd_en  (ts_rd_en),
      .rd_addr(ts_rd_addr),
      .rd_data(ts_rd_data)
  );

  bb_ram_1r1w #(
      .WIDTH(T_BIG_W),
      .DEPTH(T_BIG_D)
  ) u_two_port_macros (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (tb_wr_en),
      .wr_addr(tb_wr_addr),
      .wr_data(tb_wr_data),
      .rd_en  (tb_rd_en),
      .rd_addr(tb_rd_addr),
      .rd_data(tb_rd_data)
  );

  // reference contents and the data each port must show
  logic [P_SMALL_W-1:0] ps_ref[P_SMALL_D];
  logic [P_BIG_W-1:0] pb_ref[P_BIG_D];
  logic [T_SMALL_W-1:0] ts_ref[T_SMALL_D];
  logic [T_BIG_W-1:0] tb_ref[T_BIG_D];
  logic [P_SMALL_W-1:0] ps_expect;
  logic [P_BIG_W-1:0] pb_expect;
  logic [P_BIG_W-1:0] pc_expect;
  logic [P_BIG_W-1:0] pc_pending;
  logic [C_W-1:0] cs_ref[C_SHORT_D];
  logic [C_W-1:0] cl_ref[C_LONG_D];
  logic [C_W-1:0] cs_expect;
  logic [C_W-1:0] cs_pending;
  logic [C_W-1:0] cl_expect;
  logic [C_W-1:0] cl_pending;
  logic [T_SMALL_W-1:0] ts_expect;
  logic [T_BIG_W-1:0] tb_expect;
  bit ps_known;
  bit pb_known;
  bit pc_known;
  bit ts_known;
  bit tb_known;

  task automatic check(input string name, input logic [127:0] seen, input logic [127:0] want);
    reads++;
    if (seen !== want) begin
      errors++;
      if (errors < 10) $error("%s: read %h, expected %h", name, seen, want);
    end
  endtask

  task automatic check_row(input string name, input logic [C_W-1:0] seen,
                           input logic [C_W-1:0] want);
    reads++;
    if (seen !== want) begin
      errors++;
      if (errors < 10) $error("%s: read %h, expected %h", name, seen, want);
    end
  endtask

  function automatic logic [C_W-1:0] random_row();
    logic [C_W-1:0] row;
    for (int b = 0; b < C_W; b += 32) row[b+:32] = $urandom;
    return row;
  endfunction

  // Read data must hold from the cycle after a read until the next read, as
  // the macros do, so it is checked in every cycle and not only after reads.
  always @(negedge clk) begin
    if (ps_known) check("one-port flops", 128'(ps_rdata), 128'(ps_expect));
    if (pb_known) check("one-port macros", 128'(pb_rdata), 128'(pb_expect));
    if (pc_known) check("one-port columns", 128'(pc_rdata), 128'(pc_expect));
    if (pc_known) check_row("channel rows, reduced depth", cs_rdata, cs_expect);
    if (pc_known) check_row("channel rows, product depth", cl_rdata, cl_expect);
    if (ts_known) check("two-port flops", 128'(ts_rd_data), 128'(ts_expect));
    if (tb_known) check("two-port macros", 128'(tb_rd_data), 128'(tb_expect));
  end

  // Addresses are written before they are read, so no check sees a word the
  // bench has not written.
  bit ps_written[P_SMALL_D];
  bit pb_written[P_BIG_D];
  bit cs_written[C_SHORT_D];
  bit cl_written[C_LONG_D];
  bit ts_written[T_SMALL_D];
  bit tb_written[T_BIG_D];

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    {ps_en, ps_we, pb_en, pb_we, cs_en, cs_we, cl_en, cl_we} = '0;
    {ts_wr_en, ts_rd_en, tb_wr_en, tb_rd_en} = '0;
    {ps_known, pb_known, ts_known, tb_known} = '0;
    pc_known   = 1'b1;
    pc_expect  = '0;
    pc_pending = '0;
    cs_expect = '0;
    cs_pending = '0;
    cl_expect = '0;
    cl_pending = '0;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;

    for (int unsigned op = 0; op < OPS; op++) begin
      // the column registers read one edge after the request, for one cycle
      @(posedge clk);
      pc_expect = pc_pending;
      cs_expect = cs_pending;
      cl_expect = cl_pending;
      #1;

      // one-port flops
      ps_addr  = $urandom_range(P_SMALL_D - 1);
      ps_wdata = P_SMALL_W'({$urandom, $urandom});
      ps_en    = ($urandom_range(3) != 0);
      ps_we    = !ps_written[ps_addr] || ($urandom_range(1) == 0);

      // one-port macros, addresses in both macro rows
      pb_addr  = ($urandom_range(1) == 0) ? $urandom_range(63) : 2048 + $urandom_range(63);
      pb_wdata = P_BIG_W'({$urandom, $urandom});
      pb_en    = ($urandom_range(3) != 0);
      pb_we    = !pb_written[pb_addr] || ($urandom_range(1) == 0);

      // channel rows, every address of the short array, both macro rows of the long one
      cs_addr  = $urandom_range(C_SHORT_D - 1);
      cs_wdata = random_row();
      cs_en    = ($urandom_range(3) != 0);
      cs_we    = !cs_written[cs_addr] || ($urandom_range(1) == 0);

      cl_addr  = ($urandom_range(1) == 0) ? $urandom_range(31) : C_LONG_D - 1 - $urandom_range(31);
      cl_wdata = random_row();
      cl_en    = ($urandom_range(3) != 0);
      cl_we    = !cl_written[cl_addr] || ($urandom_range(1) == 0);

      // two-port flops and macros
      ts_wr_addr = $urandom_range(T_SMALL_D - 1);
      ts_wr_data = T_SMALL_W'({$urandom, $urandom});
      ts_wr_en   = ($urandom_range(1) == 0);
      ts_rd_addr = $urandom_range(T_SMALL_D - 1);
      ts_rd_en   = ts_written[ts_rd_addr] && ($urandom_range(2) == 0);

      tb_wr_addr = $urandom_range(T_BIG_D - 1);
      tb_wr_data = T_BIG_W'({$urandom, $urandom, $urandom});
      tb_wr_en   = ($urandom_range(1) == 0);
      tb_rd_addr = $urandom_range(T_BIG_D - 1);
      tb_rd_en   = tb_written[tb_rd_addr] && ($urandom_range(2) == 0);

      // reference, updated as the edge will
      @(posedge clk);
      if (ps_en && !ps_we) begin
        ps_expect = ps_ref[ps_addr];
        ps_known  = 1'b1;
      end
      if (ps_en && ps_we) begin
        ps_ref[ps_addr]     = ps_wdata;
        ps_written[ps_addr] = 1'b1;
      end
      pc_expect  = '0;
      pc_pending = (pb_en && !pb_we) ? pb_ref[pb_addr] : '0;
      if (pb_en && !pb_we) begin
        pb_expect = pb_ref[pb_addr];
        pb_known  = 1'b1;
      end
      if (pb_en && pb_we) begin
        pb_ref[pb_addr]     = pb_wdata;
        pb_written[pb_addr] = 1'b1;
      end
      cs_expect  = '0;
      cs_pending = (cs_en && !cs_we) ? cs_ref[cs_addr] : '0;
      if (cs_en && cs_we) begin
        cs_ref[cs_addr]     = cs_wdata;
        cs_written[cs_addr] = 1'b1;
      end
      cl_expect  = '0;
      cl_pending = (cl_en && !cl_we) ? cl_ref[cl_addr] : '0;
      if (cl_en && cl_we) begin
        cl_ref[cl_addr]     = cl_wdata;
        cl_written[cl_addr] = 1'b1;
      end
      // a read of the word written in the same cycle returns the old data
      if (ts_rd_en) begin
        ts_expect = ts_ref[ts_rd_addr];
        ts_known  = 1'b1;
      end
      if (ts_wr_en) begin
        ts_ref[ts_wr_addr]     = ts_wr_data;
        ts_written[ts_wr_addr] = 1'b1;
      end
      if (tb_rd_en) begin
        tb_expect = tb_ref[tb_rd_addr];
        tb_known  = 1'b1;
      end
      if (tb_wr_en) begin
        tb_ref[tb_wr_addr]     = tb_wr_data;
        tb_written[tb_wr_addr] = 1'b1;
      end
      #1;
      {ps_en, pb_en, cs_en, cl_en, ts_wr_en, ts_rd_en, tb_wr_en, tb_rd_en} = '0;
    end

    if (reads < OPS) begin
      errors++;
      $error("only %0d checks", reads);
    end
    if (errors != 0) $fatal(1, "FAIL bb_ram_tb: %0d errors in %0d checks", errors, reads);
    $display("PASS bb_ram_tb: %0d checks", reads);
    $finish;
  end

endmodule
