// Channel-memory bank ownership, bound into bb_chan_mem
module bb_bank_props #(
    parameter int unsigned BANKS = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             claim,
    input logic             claim_bank,
    input logic [BANKS-1:0] qr_write,
    input logic [BANKS-1:0] vec_read,
    input logic [BANKS-1:0] bank_release,
    input logic [BANKS-1:0] bank_free,
    input logic [BANKS-1:0] bank_ready
);

  // claims not yet released, and banks read since their claim
  logic [BANKS-1:0] held_q;
  logic [BANKS-1:0] read_q;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic claimed;

    assign claimed = claim && (claim_bank == 1'(b));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[b] <= 1'b0;
        read_q[b] <= 1'b0;
      end else if (bank_release[b]) begin
        held_q[b] <= 1'b0;
        read_q[b] <= 1'b0;
      end else begin
        held_q[b] <= held_q[b] || claimed;
        read_q[b] <= read_q[b] || vec_read[b];
      end
    end

    // one release per claim, and a held bank is never claimed again
    a_claim_free :
    assert property (@(posedge clk) disable iff (!rst_n) !claimed || !held_q[b]);

    a_release_held :
    assert property (@(posedge clk) disable iff (!rst_n) !bank_release[b] || held_q[b]);

    // the QR and the vectors use only a held bank
    a_write_held :
    assert property (@(posedge clk) disable iff (!rst_n) !qr_write[b] || held_q[b]);

    a_read_held :
    assert property (@(posedge clk) disable iff (!rst_n) !vec_read[b] || held_q[b]);

    // the shadow follows the bank state, and vectors read only a ready bank
    a_held_busy :
    assert property (@(posedge clk) disable iff (!rst_n) held_q[b] == !bank_free[b]);

    a_read_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(read_q[b] || vec_read[b]) || bank_ready[b]);

    // once a vector has read the bank, the QR never writes it again in this claim
    a_no_write_after_read :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !qr_write[b] || !(read_q[b] || vec_read[b]));
  end

endmodule
