// Reference model imports; include inside a module or package that sees bb_pkg
`ifndef BB_MODEL_DPI_SVH
`define BB_MODEL_DPI_SVH

// unit level
import "DPI-C" function void bb_model_qr(
  input bit [$bits(bb_pkg::bb_qr_req_t)-1:0] req,
  output bit [$bits(bb_pkg::bb_chan_row_t)-1:0] row
);

import "DPI-C" function void bb_model_rotate(
  input bit [$bits(bb_pkg::bb_vec_t)-1:0] vec,
  input bit [$bits(bb_pkg::bb_chan_row_t)-1:0] row,
  output bit [$bits(bb_pkg::bb_lane_req_t)-1:0] lane_req
);

import "DPI-C" function void bb_model_lane(
  input bit [$bits(bb_pkg::bb_lane_req_t)-1:0] req,
  output bit [$bits(bb_pkg::bb_lane_rsp_t)-1:0] rsp
);

// Survivor list after stage 1..8 of the last bb_model_lane call. Entry n of
// recs is a bb_surv_rec_t, entry n of metrics is {valid, a, c}. Returns the
// list length, or -1 for a stage out of range.
import "DPI-C" function int bb_model_lane_stage(
  input int stage,
  output bit [bb_pkg::BB_K_MAX*$bits(bb_pkg::bb_surv_rec_t)-1:0] recs,
  output bit [bb_pkg::BB_K_MAX*(2*bb_pkg::BB_METRIC_W+1)-1:0] metrics
);

// Sizes of the build under test: survivors, window, the N_sc limit and the
// queue depth. Resets the top-level model.
import "DPI-C" function void bb_model_config(
  input int k,
  input int window,
  input int subcarriers,
  input int queue_depth
);

// Top level. Once an edge, bb_model_edge first, then the transfers and
// register writes of that edge.
import "DPI-C" function void bb_model_reset();
import "DPI-C" function void bb_model_settings(input int unsigned value);

// Bit 0 is the enable, bit 1 set clears the expected event counts, as the
// CTRL counter clear does.
import "DPI-C" function void bb_model_enable(input int unsigned value);

import "DPI-C" function void bb_model_prior_wait(input int unsigned value);

// a time base load that takes effect in the given cycle
import "DPI-C" function void bb_model_time_load(
  input longint unsigned cycle,
  input longint unsigned value
);

// The descriptor goes in as the block's queue holds it, QR mode in qr_mmse.
import "DPI-C" function int bb_model_push(
  input bit [$bits(bb_pkg::bb_desc_t)-1:0] desc
);

// A host write to a descriptor staging register (DESC_ID to DESC_NRX) or
// DESC_PUSH, which pushes the staged descriptor, QR mode from DESC_NRX bit 8
// included. Returns 1 or 0 for a push the queue took or refused, -1 for any
// other write. A push made here must not be made again with bb_model_push.
import "DPI-C" function int bb_model_desc_write(
  input int unsigned addr,
  input int unsigned data
);

// Expected read value of ID, a staging register or DESC_PUSH. Returns 0 for
// any other address, whose value the model does not keep.
import "DPI-C" function int bb_model_desc_read(
  input int unsigned addr,
  output int unsigned data
);

// the staging registers as one descriptor
import "DPI-C" function void bb_model_desc_staged(
  output bit [$bits(bb_pkg::bb_desc_t)-1:0] desc
);

// The join at an edge: 0 nothing, 1 a vector joined, 2 a vector dropped for
// framing. input_cycle is the edge before, accepted the port transfer.
import "DPI-C" function int bb_model_edge(
  input longint unsigned cycle,
  output bit [$bits(bb_pkg::bb_rx_user_t)-1:0] user,
  output bit last,
  output longint unsigned input_cycle,
  output longint unsigned accepted
);

// beats held in the input slice of port 0 (channel), 1 (data), 2 (a-priori)
import "DPI-C" function int bb_model_held(input int port);

// one channel beat, four antennas of the group in TUSER
import "DPI-C" function void bb_model_chan_beat(
  input bit [bb_pkg::BB_BEAT_ENTRIES*$bits(bb_pkg::bb_cplx_t)-1:0] data,
  input bit [$bits(bb_pkg::bb_chan_user_t)-1:0] user,
  input bit last,
  input longint unsigned cycle
);

import "DPI-C" function void bb_model_prior_beat(
  input bit [bb_pkg::BB_LLR_BITS-1:0] data,
  input bit [$bits(bb_pkg::bb_prior_user_t)-1:0] user,
  input longint unsigned cycle
);

import "DPI-C" function void bb_model_rx_beat(
  input bit [bb_pkg::BB_ANTENNAS*$bits(bb_pkg::bb_cplx_t)-1:0] data,
  input bit [$bits(bb_pkg::bb_rx_user_t)-1:0] user,
  input bit last,
  input longint unsigned cycle
);

import "DPI-C" function int bb_model_pop(
  output bit [bb_pkg::BB_LLR_BITS-1:0] data,
  output bit [$bits(bb_pkg::bb_llr_user_t)-1:0] user,
  output bit last,
  output int unsigned ready_known
);

// The next channel-memory row write the QR must make, for a write seen at
// cycle in observed_bank. Returns 0 when none is expected, 1 when bank comes
// from the claim rule, 2 when it comes from the packet's first write (the
// same-bank rule). A reset drops the rows not yet written.
import "DPI-C" function int bb_model_row_pop(
  input longint unsigned cycle,
  input int observed_bank,
  output int bank,
  output int subcarrier,
  output int pkt_id,
  output bit [$bits(bb_pkg::bb_chan_row_t)-1:0] row
);

// rows still to be written, and the cycle by which the last of them is due
import "DPI-C" function int bb_model_rows_left();
import "DPI-C" function longint unsigned bb_model_rows_deadline();

// rows expected since bb_model_config, and those of them a reset dropped
import "DPI-C" function void bb_model_row_counts(output int queued, output int dropped);

// expected count of an event code, -1 where the model cannot predict it
import "DPI-C" function int bb_model_events(input int code);

// the same, counting only the events that have taken effect in the registers
import "DPI-C" function int bb_model_effective_events(input int code);

// vectors whose readiness depends on QR timing, not counted in NOT_READY
import "DPI-C" function int bb_model_ready_unknown();

// transfers the model saw that the block should not have accepted
import "DPI-C" function int bb_model_anomalies();

// expected value of the ID register
import "DPI-C" function int unsigned bb_model_id();

// expected reset value of DESC_NRX
import "DPI-C" function int unsigned bb_model_nrx_reset();

// L and the timestamp delay of the configured build, -1 for a build that is
// neither the product nor the reduced one
import "DPI-C" function int bb_model_latency();
import "DPI-C" function int bb_model_timestamp_delay();

// cycles from the QR's acceptance of a matrix to its row write
import "DPI-C" function int bb_model_qr_latency();

`endif
