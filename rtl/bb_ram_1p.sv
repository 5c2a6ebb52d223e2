// One-port RAM wrapper
//
// Arrays up to 4,096 bits are flops. Larger ones are tiled from the ASAP7
// fakeram7 macros: a deep array uses the 2048x39 macro, a shallow wide one the
// 64x256 or 256x256 macro. Read data is valid from the cycle after a read
// until the next read. With COLUMN_REGS every macro column registers its own
// copy of en, we and addr, so that a RAM spread over the floorplan is driven
// from flops beside its macros. A request then reaches the macros one cycle
// later, wdata must come in that later cycle, and read data is zero after a
// cycle with no read.
module bb_ram_1p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter bit COLUMN_REGS = 1'b0
) (
    input  logic                     clk,
    input  logic                     rst_n,  // the address check and column registers
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_LIMIT = 4096;
  localparam bit USE_FLOPS = (WIDTH * DEPTH) <= FLOP_LIMIT;

  // macro choice
  localparam int unsigned MACRO_DEPTH = (DEPTH > 256) ? 2048 : (DEPTH > 64) ? 256 : 64;
  localparam int unsigned MACRO_WIDTH = (DEPTH > 256) ? 39 : 256;
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * MACRO_WIDTH;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    // Reads past the end of a non-power-of-two array return zero, so that
    // synthesis and simulation agree on addresses the design never uses.
    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= (32'(addr) < DEPTH) ? mem[addr] : '0;
      end
    end
  end else if (COLUMN_REGS) begin : g_columns
    logic [   PAD_W-1:0] wdata_pad;
    // the padding of the last column is never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [   PAD_W-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [    ROWS-1:0] row_ce;
    logic [MACRO_AW-1:0] macro_addr;

    assign wdata_pad = PAD_W'(wdata);

    if (ROWS > 1) begin : g_split
      for (genvar row = 0; row < ROWS; row++) begin : g_row
        assign row_ce[row] = en && (ROW_W'(addr >> MACRO_AW) == ROW_W'(row));
      end
      assign macro_addr = addr[MACRO_AW-1:0];
    end else begin : g_single
      assign row_ce     = en;
      assign macro_addr = MACRO_AW'(addr);
    end

    for (genvar col = 0; col < COLS; col++) begin : g_col
      // The copies have the same inputs, so synthesis must keep them apart.
      (* keep *) logic [    ROWS-1:0] ce_q;
      (* keep *) logic [    ROWS-1:0] take_q;
      (* keep *) logic                we_q;
      (* keep *) logic [MACRO_AW-1:0] addr_q;

      logic [ROWS-1:0][MACRO_WIDTH-1:0] macro_rdata;
      logic [MACRO_WIDTH-1:0]           col_rdata;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ce_q   <= '0;
          take_q <= '0;
        end else begin
          ce_q   <= row_ce;
          take_q <= we_q ? '0 : ce_q;
        end
      end

      always_ff @(posedge clk) begin
        we_q   <= we;
        addr_q <= macro_addr;
      end

      for (genvar row = 0; row < ROWS; row++) begin : g_row
        if (MACRO_DEPTH == 2048) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (ce_q[row]),
              .we_in  (we_q),
              .addr_in(addr_q),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (macro_rdata[row])
          );
        end else if (MACRO_DEPTH == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (ce_q[row]),
              .we_in  (we_q),
              .addr_in(addr_q),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (macro_rdata[row])
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (ce_q[row]),
              .we_in  (we_q),
              .addr_in(addr_q),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (macro_rdata[row])
          );
        end
      end

      // the row read at the last edge, zero after a write or no access
      always_comb begin
        col_rdata = '0;
        for (int row = 0; row < ROWS; row++) begin
          if (take_q[row]) begin
            col_rdata = macro_rdata[row];
          end
        end
      end

      assign rdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH] = col_rdata;
    end

    assign rdata = rdata_pad[WIDTH-1:0];
  end else begin : g_macros
    logic [   PAD_W-1:0]            wdata_pad;
    logic [    ROWS-1:0][PAD_W-1:0] rdata_row;
    logic [   ROW_W-1:0]            row_sel;
    logic [MACRO_AW-1:0]            macro_addr;

    assign wdata_pad = PAD_W'(wdata);

    if (ROWS > 1) begin : g_split
      assign row_sel    = ROW_W'(addr >> MACRO_AW);
      assign macro_addr = addr[MACRO_AW-1:0];
    end else begin : g_single
      assign row_sel    = '0;
      assign macro_addr = MACRO_AW'(addr);
    end


    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_ce;
      assign row_ce = en && (row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO_DEPTH == 2048) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_row[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_row[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_row[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    if (ROWS > 1) begin : g_read_mux
      logic [ROW_W-1:0] row_sel_q;

      // row select follows the read data by one cycle
      always_ff @(posedge clk) begin
        if (en && !we) begin
          row_sel_q <= row_sel;
        end
      end

      assign rdata = rdata_row[row_sel_q][WIDTH-1:0];
    end else begin : g_read_one
      assign rdata = rdata_row[0][WIDTH-1:0];
    end
  end

  if (COLUMN_REGS && USE_FLOPS) begin : g_bad_columns
    $error("bb_ram_1p: COLUMN_REGS needs a macro array, %0d x %0d is flops", DEPTH, WIDTH);
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> (32'(addr) < DEPTH))
  else $error("bb_ram_1p: address %0d out of range", addr);
`endif

endmodule
