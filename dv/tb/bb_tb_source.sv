// AXI4-Stream source driven from a queue of beats
/* verilator lint_off WIDTHEXPAND */  // counts mix int and longint on purpose
/* verilator lint_off UNUSEDSIGNAL */  // model outputs and struct fields are read in part
/* verilator lint_off BLKSEQ */  // the source decides at the falling edge
module bb_tb_source #(
    parameter int unsigned DATA_W = 128,
    parameter int unsigned USER_W = 22
) (
    input  logic                clk,
    input  longint              next_cycle,
    output logic                tvalid,
    input  logic                tready,
    output logic   [DATA_W-1:0] tdata,
    output logic   [USER_W-1:0] tuser,
    output logic                tlast
);
  import bb_tb_pkg::*;

  bb_beat      pending  [$];
  bb_beat      current;
  bit          have;
  int unsigned gap_left;
  longint      accepted;

  function automatic void push(input bb_beat beat);
    pending.push_back(beat);
  endfunction

  function automatic bit idle();
    return pending.size() == 0 && !have && !tvalid;
  endfunction

  function automatic void flush();
    pending.delete();
    have = 1'b0;
  endfunction

  initial begin
    tvalid   = 1'b0;
    tdata    = '0;
    tuser    = '0;
    tlast    = 1'b0;
    have     = 1'b0;
    gap_left = 0;
    accepted = 0;
  end

  // Decide at the falling edge, where every signal is settled, and drive at
  // the next rising edge with nonblocking assignments.
  always begin
    bit hold;
    bit present;
    bb_beat next_beat;
    @(negedge clk);
    if (tvalid && tready) accepted++;
    hold      = tvalid && !tready;
    present   = hold;
    next_beat = null;
    if (!hold) begin
      if (!have && pending.size() > 0) begin
        current  = pending.pop_front();
        have     = 1'b1;
        gap_left = current.gap;
      end
      if (have) begin
        if (gap_left > 0) gap_left--;
        else if (current.at_cycle < 0 || next_cycle >= current.at_cycle) begin
          present   = 1'b1;
          next_beat = current;
          have      = 1'b0;
        end
      end
    end

    @(posedge clk);
    tvalid <= present;
    if (next_beat != null) begin
      tdata <= next_beat.data[DATA_W-1:0];
      tuser <= next_beat.user[USER_W-1:0];
      tlast <= next_beat.last;
    end
  end

endmodule
