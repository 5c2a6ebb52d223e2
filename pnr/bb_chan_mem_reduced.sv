// Channel memory of the reduced configuration (16 subcarriers), for layout
module bb_chan_mem_reduced
  import bb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        claim,
    input logic                        claim_bank,
    input bb_settings_t                claim_settings,
    input logic                        chan_end,
    input logic                        chan_end_bank,
    input logic         [BB_NSC_W-1:0] chan_end_rows,

    input logic       qr_valid,
    input bb_qr_rsp_t qr_rsp,

    input  logic         [1:0]               bank_data_done,
    output logic         [1:0]               bank_release,
    output logic         [1:0]               bank_free,
    output logic         [1:0]               bank_ready,
    output logic         [1:0][BB_NSC_W-1:0] bank_rows,
    output bb_settings_t [1:0]               bank_settings,

    input  logic                       read_valid,
    input  logic                       read_bank,
    input  logic         [BB_SC_W-1:0] read_addr,
    input  logic                       in_valid,
    input  bb_vec_t                    in_vec,
    output logic                       out_valid,
    output bb_vec_t                    out_vec,
    output bb_chan_row_t               out_row
);

  bb_chan_mem #(
      .CFG(BB_CFG_REDUCED)
  ) u_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .claim         (claim),
      .claim_bank    (claim_bank),
      .claim_settings(claim_settings),
      .chan_end      (chan_end),
      .chan_end_bank (chan_end_bank),
      .chan_end_rows (chan_end_rows),
      .qr_valid      (qr_valid),
      .qr_rsp        (qr_rsp),
      .bank_data_done(bank_data_done),
      .bank_release  (bank_release),
      .bank_free     (bank_free),
      .bank_ready    (bank_ready),
      .bank_rows     (bank_rows),
      .bank_settings (bank_settings),
      .read_valid    (read_valid),
      .read_bank     (read_bank),
      .read_addr     (read_addr),
      .in_valid      (in_valid),
      .in_vec        (in_vec),
      .out_valid     (out_valid),
      .out_vec       (out_vec),
      .out_row       (out_row)
  );

endmodule
