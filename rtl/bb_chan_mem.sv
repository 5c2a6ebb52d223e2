// Channel memory
//
// Two banks of one QR row per subcarrier, each a one-port RAM, with the state
// and packet context of the packet that owns the bank. The sorted QR writes a
// bank while it fills and the vector pipeline reads a bank once it is ready, so
// the two never meet on one port. A bank is released when its rows are all
// written and the data side has finished its packet. Every macro pin is driven
// from a register beside its macro column, so the ingest sends each read one
// cycle ahead of its vector. The release leaves from a register as well.
module bb_chan_mem #(
    parameter bb_pkg::bb_cfg_t CFG = bb_pkg::BB_CFG_PRODUCT,
    parameter type rsp_t = bb_pkg::bb_qr_rsp_t,
    parameter type vec_t = bb_pkg::bb_vec_t,
    parameter type row_t = bb_pkg::bb_chan_row_t,
    localparam int unsigned NSC_W = bb_pkg::BB_NSC_W,
    localparam int unsigned SC_W = bb_pkg::BB_SC_W
) (
    input logic clk,
    // the assertions use rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // packet context from ingest
    input logic                             claim,
    input logic                             claim_bank,
    input bb_pkg::bb_settings_t             claim_settings,
    input logic                             chan_end,
    input logic                             chan_end_bank,
    input logic                 [NSC_W-1:0] chan_end_rows,

    // sorted QR rows
    input logic qr_valid,
    input rsp_t qr_rsp,

    // bank status
    input  logic                 [1:0]            bank_data_done,
    output logic                 [1:0]            bank_release,
    output logic                 [1:0]            bank_free,
    output logic                 [1:0]            bank_ready,
    output logic                 [1:0][NSC_W-1:0] bank_rows,
    output bb_pkg::bb_settings_t [1:0]            bank_settings,

    // vector pipeline, the read one cycle ahead of its vector
    input  logic            read_valid,
    input  logic            read_bank,
    // the reduced build uses the low bits only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [SC_W-1:0] read_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            in_valid,
    input  vec_t in_vec,
    output logic out_valid,
    output vec_t out_vec,
    output row_t out_row
);

  import bb_pkg::*;

  localparam int unsigned BANKS = 2;
  localparam int unsigned ROW_W = $bits(row_t);
  localparam int unsigned DEPTH = CFG.subcarriers;
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  typedef enum logic [1:0] {
    BANK_FREE   = 2'd0,
    BANK_FILL   = 2'd1,
    BANK_READY  = 2'd2,
    BANK_ACTIVE = 2'd3
  } bank_state_e;

  bank_state_e  [BANKS-1:0]            state_q;
  logic         [BANKS-1:0]            ended_q;
  logic         [BANKS-1:0][NSC_W-1:0] kept_q;
  logic         [BANKS-1:0][NSC_W-1:0] written_q;
  bb_settings_t [BANKS-1:0]            settings_q;

  logic         [BANKS-1:0]            qr_write;
  logic         [BANKS-1:0]            read_req;
  logic         [BANKS-1:0]            vec_read;
  logic         [BANKS-1:0]            qr_done;
  logic         [BANKS-1:0]            release_due;
  logic         [BANKS-1:0][ROW_W-1:0] rdata;

  // write data, shared by both banks
  row_t wdata_q;

  always_ff @(posedge clk) begin
    wdata_q <= qr_rsp.row;
  end

  // bank state
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign qr_write[b] = qr_valid && (qr_rsp.bank == 1'(b));
    assign read_req[b] = read_valid && (read_bank == 1'(b));
    assign vec_read[b] = in_valid && in_vec.read_en && (in_vec.bank == 1'(b));
    assign qr_done[b]  = ended_q[b] && (written_q[b] == kept_q[b]);

    // The release is registered, and the bank and the queue both act on it in
    // the cycle it leaves. bank_data_done is still high in that cycle, so it
    // must not be taken again.
    always_comb begin
      release_due[b] = 1'b0;
      if (bank_data_done[b] && !bank_release[b]) begin
        release_due[b] = (state_q[b] == BANK_READY) || (state_q[b] == BANK_ACTIVE) ||
            ((state_q[b] == BANK_FILL) && qr_done[b]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_release[b] <= 1'b0;
      end else begin
        bank_release[b] <= release_due[b];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[b]    <= BANK_FREE;
        ended_q[b]    <= 1'b0;
        kept_q[b]     <= '0;
        written_q[b]  <= '0;
        settings_q[b] <= BB_SETTINGS_RESET;
      end else begin
        unique case (state_q[b])
          BANK_FREE: begin
            if (claim && (claim_bank == 1'(b))) begin
              // a one-beat packet ends in the cycle it claims the bank
              state_q[b]    <= BANK_FILL;
              ended_q[b]    <= chan_end && (chan_end_bank == 1'(b));
              kept_q[b]     <= chan_end_rows;
              written_q[b]  <= '0;
              settings_q[b] <= claim_settings;
            end
          end
          BANK_FILL: begin
            if (qr_write[b]) begin
              written_q[b] <= written_q[b] + 1'b1;
            end
            if (chan_end && (chan_end_bank == 1'(b))) begin
              ended_q[b] <= 1'b1;
              kept_q[b]  <= chan_end_rows;
            end
            if (qr_done[b]) begin
              state_q[b] <= BANK_READY;
            end
          end
          BANK_READY: begin
            if (bank_release[b]) begin
              state_q[b] <= BANK_FREE;
            end else if (vec_read[b]) begin
              state_q[b] <= BANK_ACTIVE;
            end
          end
          BANK_ACTIVE: begin
            if (bank_release[b]) begin
              state_q[b] <= BANK_FREE;
            end
          end
          default: state_q[b] <= BANK_FREE;
        endcase
      end
    end

    assign bank_free[b] = (state_q[b] == BANK_FREE);
    assign bank_ready[b] = (state_q[b] == BANK_READY) || (state_q[b] == BANK_ACTIVE);
    assign bank_rows[b] = kept_q[b];
    assign bank_settings[b] = settings_q[b];

    // RAM
    // The wrapper registers the request beside every macro column, and the
    // write data one register above serves both banks. A write reaches the
    // macros one cycle after its QR row and a read in the cycle of its vector.
    // Writes land only in FILL or the cycle after it, and reads start at least
    // two cycles after READY, so they never meet.
    logic              ram_en;
    logic [ADDR_W-1:0] ram_addr;

    assign ram_en   = qr_write[b] || read_req[b];
    assign ram_addr = qr_write[b] ? ADDR_W'(qr_rsp.addr) : ADDR_W'(read_addr);

    bb_ram_1p #(
        .WIDTH      (ROW_W),
        .DEPTH      (DEPTH),
        .COLUMN_REGS(1'b1)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (ram_en),
        .we   (qr_write[b]),
        .addr (ram_addr),
        .wdata(wdata_q),
        .rdata(rdata[b])
    );
  end

  // read pipeline
  logic read_valid_q;
  vec_t read_vec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      out_valid    <= 1'b0;
    end else begin
      read_valid_q <= in_valid;
      out_valid    <= read_valid_q;
    end
  end

  // A bank that was not read gives zeros, so not-ready and index-error
  // vectors take a row of zeros and the two banks can simply be ORed.
  always_ff @(posedge clk) begin
    read_vec_q <= in_vec;
    out_vec    <= read_vec_q;
    out_row    <= row_t'(rdata[0] | rdata[1]);
  end

`ifndef SYNTHESIS
  for (genvar b = 0; b < BANKS; b++) begin : g_check
    a_qr_writes_fill :
    assert property (@(posedge clk) disable iff (!rst_n) qr_write[b] |-> state_q[b] == BANK_FILL);

    a_read_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        vec_read[b] |-> (state_q[b] == BANK_READY) || (state_q[b] == BANK_ACTIVE));

    a_port_single :
    assert property (@(posedge clk) disable iff (!rst_n) !(qr_write[b] && read_req[b]));

    // the read sent ahead matches its vector
    a_read_ahead :
    assert property (@(posedge clk) disable iff (!rst_n) vec_read[b] == $past(read_req[b]));

    a_read_addr :
    assert property (@(posedge clk) disable iff (!rst_n)
        vec_read[b] |-> ADDR_W'($past(read_addr)) == ADDR_W'(in_vec.meta.subcarrier));

    a_unread_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(read_valid_q && read_vec_q.read_en && read_vec_q.bank == 1'(b)) |-> rdata[b] == '0);

    a_claim_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        claim && (claim_bank == 1'(b)) |-> state_q[b] == BANK_FREE);

    a_end_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
        chan_end && (chan_end_bank == 1'(b)) |->
        (state_q[b] == BANK_FILL && !ended_q[b]) || (claim && (claim_bank == 1'(b))));

    // a release is due only once the rows are written, and the bank leaves
    // FILL at that same edge
    a_release_not_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_release[b] |-> state_q[b] != BANK_FILL);

    a_rows_bound :
    assert property (@(posedge clk) disable iff (!rst_n) ended_q[b] |-> written_q[b] <= kept_q[b]);

    a_read_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        vec_read[b] |-> NSC_W'(in_vec.meta.subcarrier) < kept_q[b]);
  end

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##2 out_valid);

  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, 2));
`endif

endmodule
