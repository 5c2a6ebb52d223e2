// QR rows on their way into the channel-memory banks, bound into bb_mimo_top
module bb_fill_props
  import bb_pkg::*;
#(
    parameter int unsigned LATENCY = bb_qr_pkg::QR_LATENCY
) (
    input logic clk,
    input logic rst_n,

    // sorted QR
    input logic               qr_in_valid,
    input logic               qr_in_ready,
    input logic               qr_in_bank,
    input logic [BB_SC_W-1:0] qr_in_addr,
    input logic               qr_out_valid,
    input logic               qr_out_bank,
    input logic [BB_SC_W-1:0] qr_out_addr,

    // channel side of the ingest
    input logic [         1:0] chan_state,
    input logic                chan_bank,
    input logic [BB_NSC_W-1:0] chan_index,

    // channel-memory banks
    input logic [1:0][         1:0] bank_state,
    input logic [1:0]               bank_ended,
    input logic [1:0][BB_NSC_W-1:0] bank_kept,
    input logic [1:0][BB_NSC_W-1:0] bank_written
);

  // encodings of bb_ingest_chan and bb_chan_mem
  localparam logic [1:0] CHAN_OPEN = 2'd1;
  localparam logic [1:0] BANK_FILL = 2'd1;

  localparam int unsigned COUNT_W = $clog2(LATENCY + 1);

  // QR latency, tags and counts, proved on the unit alone
  logic [1:0][COUNT_W-1:0] occupancy;

  bb_qr_props #(
      .LATENCY(LATENCY),
      .ADDR_W (BB_SC_W)
  ) u_qr_flight (
      .clk         (clk),
      .rst_n       (rst_n),
      .accept      (qr_in_valid && qr_in_ready),
      .in_bank     (qr_in_bank),
      .in_addr     (qr_in_addr),
      .out_valid   (qr_out_valid),
      .out_bank    (qr_out_bank),
      .out_addr    (qr_out_addr),
      .occupancy   (occupancy)
  );

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic               fill;
    logic               open_here;
    logic [COUNT_W:0]    pending;
    logic [BB_NSC_W-1:0] issued;

    assign fill      = bank_state[b] == BANK_FILL;
    assign open_here = chan_state == CHAN_OPEN && chan_bank == 1'(b);

    // rows of this bank in the request register and inside the QR
    assign pending = (COUNT_W + 1)'(occupancy[b]) + (COUNT_W + 1)'(qr_in_valid && qr_in_bank == 1'(b));

    // rows sent to the QR since the claim
    assign issued = open_here ? chan_index : bank_kept[b];

    // a filling bank has written the rows sent to it but those still on their way
    a_fill_count :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !fill || bank_written[b] + BB_NSC_W'(pending) == issued);

    // and no other bank has a row on its way
    a_fill_only :
    assert property (@(posedge clk) disable iff (!rst_n) fill || pending == '0);

    // the channel side sends rows only to its own bank, which fills until its end
    a_open_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !open_here || (fill && !bank_ended[b]));

    a_fill_open :
    assert property (@(posedge clk) disable iff (!rst_n) !fill || bank_ended[b] || open_here);
  end

endmodule
