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
  output bit [16*9-1:0] recs,
  output bit [16*41-1:0] metrics
);

// top level, in the order the monitors see accepted transfers
import "DPI-C" function void bb_model_reset();
import "DPI-C" function void bb_model_settings(input int unsigned value);

// Bit 0 is the enable, which changes no result. Bit 1 set clears the
// expected event counts, as the CTRL counter clear does.
import "DPI-C" function void bb_model_enable(input int unsigned value);

import "DPI-C" function int bb_model_push(
  input bit [$bits(bb_pkg::bb_desc_t)-1:0] desc
);

import "DPI-C" function void bb_model_chan_beat(
  input bit [127:0] data,
  input bit [21:0] user,
  input bit last,
  input longint unsigned cycle
);

import "DPI-C" function void bb_model_prior_offer(
  input bit [319:0] data,
  input bit [23:0] user
);

// Drops the offered a-priori beats not yet consumed, for a testbench that
// flushes its a-priori source together with a reset.
import "DPI-C" function void bb_model_prior_flush();

import "DPI-C" function void bb_model_rx_beat(
  input bit [127:0] data,
  input bit [32:0] user,
  input bit last,
  input longint unsigned cycle
);

import "DPI-C" function int bb_model_pop(
  output bit [319:0] data,
  output bit [103:0] user,
  output bit last,
  output int unsigned ready_known
);

// expected count of an event code, -1 where the model cannot predict it
import "DPI-C" function int bb_model_events(input int code);

// vectors whose readiness depends on QR timing, not counted in NOT_READY
import "DPI-C" function int bb_model_ready_unknown();

// transfers the model saw that the block should not have accepted
import "DPI-C" function int bb_model_anomalies();

`endif
