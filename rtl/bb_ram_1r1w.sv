// Two-port RAM wrapper, one read and one write port
//
// Arrays up to 4,096 bits are flops. Larger ones are tiled from the ASAP7
// fakeregfile macros (32x46, 64x64 or 128x64). Read data is valid from the
// cycle after a read until the next read; a read of the address written in
// the same cycle returns the old data.
module bb_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             rst_n,    // the address checks only
    input  logic             wr_en,
    input  logic [   AW-1:0] wr_addr,
    input  logic [WIDTH-1:0] wr_data,
    input  logic             rd_en,
    input  logic [   AW-1:0] rd_addr,
    output logic [WIDTH-1:0] rd_data
);

  localparam int unsigned FLOP_LIMIT = 4096;
  localparam bit USE_FLOPS = (WIDTH * DEPTH) <= FLOP_LIMIT;

  // macro choice
  localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned MACRO_WIDTH = (DEPTH <= 32) ? 46 : 64;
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
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= (32'(rd_addr) < DEPTH) ? mem[rd_addr] : '0;
      end
    end
  end else begin : g_macros
    logic [   PAD_W-1:0]            wr_data_pad;
    logic [    ROWS-1:0][PAD_W-1:0] rd_data_row;
    logic [   ROW_W-1:0]            wr_row;
    logic [   ROW_W-1:0]            rd_row;
    logic [MACRO_AW-1:0]            wr_macro_addr;
    logic [MACRO_AW-1:0]            rd_macro_addr;

    assign wr_data_pad = PAD_W'(wr_data);

    if (ROWS > 1) begin : g_split
      assign wr_row        = ROW_W'(wr_addr >> MACRO_AW);
      assign rd_row        = ROW_W'(rd_addr >> MACRO_AW);
      assign wr_macro_addr = wr_addr[MACRO_AW-1:0];
      assign rd_macro_addr = rd_addr[MACRO_AW-1:0];
    end else begin : g_single
      assign wr_row        = '0;
      assign rd_row        = '0;
      assign wr_macro_addr = MACRO_AW'(wr_addr);
      assign rd_macro_addr = MACRO_AW'(rd_addr);
    end


    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_wen;
      logic row_ren;
      assign row_wen = wr_en && (wr_row == ROW_W'(row));
      assign row_ren = rd_en && (rd_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .rclk     (clk),
              .wen_in   (row_wen),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .ren_in   (row_ren),
              .raddr_in (rd_macro_addr),
              .rdata_out(rd_data_row[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .rclk     (clk),
              .wen_in   (row_wen),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .ren_in   (row_ren),
              .raddr_in (rd_macro_addr),
              .rdata_out(rd_data_row[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .rclk     (clk),
              .wen_in   (row_wen),
              .waddr_in (wr_macro_addr),
              .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .ren_in   (row_ren),
              .raddr_in (rd_macro_addr),
              .rdata_out(rd_data_row[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    if (ROWS > 1) begin : g_read_mux
      logic [ROW_W-1:0] rd_row_q;

      // row select follows the read data by one cycle
      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_data = rd_data_row[rd_row_q][WIDTH-1:0];
    end else begin : g_read_one
      assign rd_data = rd_data_row[0][WIDTH-1:0];
    end
  end

`ifndef SYNTHESIS
  a_write_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> (32'(wr_addr) < DEPTH))
  else $error("bb_ram_1r1w: write address %0d out of range", wr_addr);
  a_read_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> (32'(rd_addr) < DEPTH))
  else $error("bb_ram_1r1w: read address %0d out of range", rd_addr);
`endif

endmodule
