// Channel-memory rows written by the QR, against the model's, included in the testbench module

// the block's rows by packet id and subcarrier, for the checks of R and the
// sort, with the cycle and bank of each write
bb_chan_row_t written_rows[int];
longint       written_cycle[int];
bit           written_bank[int];

longint rows_checked;
longint rows_by_rule;
longint rows_by_first_write;

function automatic int row_key(input int unsigned pkt_id, input int unsigned sc);
  return int'(pkt_id) * 4096 + int'(sc);
endfunction

// The row the block wrote for one subcarrier of a packet. A missing row
// fails, so a check that reads it never passes on nothing.
function automatic bit written_row(input int unsigned pkt_id, input int unsigned sc,
                                   output bb_chan_row_t row);
  row = '0;
  if (!written_rows.exists(row_key(pkt_id, sc))) begin
    fail($sformatf("no channel-memory row seen for packet %0d sc %0d", pkt_id, sc));
    return 1'b0;
  end
  row = written_rows[row_key(pkt_id, sc)];
  return 1'b1;
endfunction

`ifndef BB_NETLIST

// first field in which two rows differ, in the order of the specification's list
function automatic string row_difference(input bb_chan_row_t seen, input bb_chan_row_t expected);
  string pairs[BB_OFFDIAG] = '{"(0,1)", "(0,2)", "(0,3)", "(1,2)", "(1,3)", "(2,3)"};
  for (int k = 0; k < BB_STREAMS; k++)
    if (seen.r_diag[k] !== expected.r_diag[k])
      return $sformatf("r_diag[%0d] %0d, expected %0d", k, $signed(seen.r_diag[k]),
                       $signed(expected.r_diag[k]));
  for (int n = 0; n < BB_OFFDIAG; n++)
    if (seen.r_off[n] !== expected.r_off[n])
      return $sformatf("r_off %s (%0d, %0d), expected (%0d, %0d)", pairs[n],
                       $signed(seen.r_off[n][BB_R_W-1:0]), $signed(seen.r_off[n][2*BB_R_W-1:BB_R_W]),
                       $signed(expected.r_off[n][BB_R_W-1:0]),
                       $signed(expected.r_off[n][2*BB_R_W-1:BB_R_W]));
  for (int k = 0; k < BB_STREAMS; k++)
    for (int i = 0; i < BB_ANTENNAS; i++)
      if (seen.qh[k][i] !== expected.qh[k][i])
        return $sformatf("qh[%0d][%0d] (%0d, %0d), expected (%0d, %0d)", k, i,
                         $signed(seen.qh[k][i][BB_QH_W-1:0]), $signed(seen.qh[k][i][2*BB_QH_W-1:BB_QH_W]),
                         $signed(expected.qh[k][i][BB_QH_W-1:0]),
                         $signed(expected.qh[k][i][2*BB_QH_W-1:BB_QH_W]));
  if (seen.perm !== expected.perm)
    return $sformatf("perm %p, expected %p", seen.perm, expected.perm);
  if (seen.mods !== expected.mods)
    return $sformatf("mods %p, expected %p", seen.mods, expected.mods);
  if (seen.zero_diag !== expected.zero_diag)
    return $sformatf("zero_diag %b, expected %b", seen.zero_diag, expected.zero_diag);
  return "";
endfunction

function automatic void row_seen(input bb_qr_rsp_t write);
  int kind;
  int bank;
  int sc;
  int pkt_id;
  bit [$bits(bb_chan_row_t)-1:0] bits;
  bb_chan_row_t expected;
  string difference;

  if ($isunknown({write.bank, write.addr})) begin
    fail($sformatf("row write with bank %b sc %h at cycle %0d", write.bank, write.addr, cyc));
    return;
  end
  kind = bb_model_row_pop(cyc, int'(write.bank), bank, sc, pkt_id, bits);
  if (kind == 0) begin
    fail($sformatf("row write to bank %0d sc %0d at cycle %0d, none expected", write.bank,
                   write.addr, cyc));
    return;
  end
  expected = bb_chan_row_t'(bits);
  rows_checked++;
  if (kind == 1) rows_by_rule++;
  else rows_by_first_write++;

  written_rows[row_key(pkt_id, sc)]  = write.row;
  written_cycle[row_key(pkt_id, sc)] = cyc;
  written_bank[row_key(pkt_id, sc)]  = write.bank;
  if (write.bank !== 1'(bank) || write.addr !== BB_SC_W'(sc)) begin
    fail($sformatf("row of packet %0d written to bank %0d sc %0d at cycle %0d, expected bank %0d%s sc %0d",
                   pkt_id, write.bank, write.addr, cyc, bank,
                   kind == 1 ? "" : " (its first row's)", sc));
    return;
  end
  difference = row_difference(write.row, expected);
  if (difference != "")
    fail($sformatf("row of packet %0d, bank %0d sc %0d at cycle %0d: %s", pkt_id, bank, sc, cyc,
                   difference));
endfunction

// Every write of the QR, in the order the model expects them. The block
// clears its QR at reset, so a write seen in reset is a fault.
always @(negedge clk) begin
  if (u_dut.qr_out_valid === 1'b1) begin
    if (in_reset) fail($sformatf("row write to sc %0d during reset", u_dut.qr_out_rsp.addr));
    else row_seen(u_dut.qr_out_rsp);
  end else if (u_dut.qr_out_valid !== 1'b0 && !in_reset) begin
    fail($sformatf("QR write valid %b at cycle %0d", u_dut.qr_out_valid, cyc));
  end
end

// Rows still in the QR when the inputs are done are waited for up to the
// bound after their packet's last channel beat. A reset drops those in
// flight, in the block and in the model.
task automatic rows_finish();
  longint unsigned due;
  int queued;
  int dropped;
  due = bb_model_rows_deadline();
  while (bb_model_rows_left() > 0 && (in_reset || longint'(cyc) <= longint'(due))) @(negedge clk);
  if (bb_model_rows_left() > 0)
    fail($sformatf("%0d channel-memory rows not written by cycle %0d", bb_model_rows_left(), due));
  bb_model_row_counts(queued, dropped);
  $display("figures: %0d channel-memory rows checked (bank by the claim rule %0d, by the packet's first row %0d), %0d dropped by a reset",
           rows_checked, rows_by_rule, rows_by_first_write, dropped);
  if (queued > dropped && rows_checked == 0)
    fail($sformatf("%0d rows expected and none seen written", queued - dropped));
endtask

`else

task automatic rows_finish();
  $display("figures: channel-memory rows not checked, the netlist has no QR write port");
endtask

`endif
