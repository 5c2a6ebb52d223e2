// Cover points of the test plan, included in the testbench module
/* verilator lint_off WIDTHEXPAND */  // counts mix int and longint on purpose

// Hit counts per bin, printed at the end of the run as one line per cover
// point: "COVER point bin=hits bin=hits ...". Verilator returns no figure
// from get_coverage(), so the bench keeps its own counts next to the
// covergroups.
class bb_cover_table;
  string       point_of[$];
  string       bin_of  [$];
  int unsigned hits    [$];

  function int find(input string point, input string bin);
    foreach (point_of[k]) if (point_of[k] == point && bin_of[k] == bin) return k;
    return -1;
  endfunction

  function void declare(input string point, input string bin);
    if (find(point, bin) >= 0) return;
    point_of.push_back(point);
    bin_of.push_back(bin);
    hits.push_back(0);
  endfunction

  function void hit(input string point, input string bin);
    int k;
    k = find(point, bin);
    if (k < 0) begin
      fail($sformatf("cover point %s has no bin %s", point, bin));
      return;
    end
    hits[k]++;
  endfunction

  function void report();
    string done[$];
    foreach (point_of[k]) begin
      string line;
      bit seen;
      seen = 1'b0;
      foreach (done[d]) if (done[d] == point_of[k]) seen = 1'b1;
      if (seen) continue;
      done.push_back(point_of[k]);
      line = {"COVER ", point_of[k]};
      foreach (point_of[n])
      if (point_of[n] == point_of[k])
        line = {line, $sformatf(" %s=%0d", bin_of[n], hits[n])};
      $display("%s", line);
    end
  endfunction
endclass

bb_cover_table cover_table = new();
bit            cover_active;
bit            cover_shapes_active;  // directed tests report the shape bins alone
bit            cover_channel_active;

string mod_names[MODULATIONS] = '{"qpsk", "qam16", "qam64", "qam256", "qam1024", "qam4096"};
string overrun_position_names[3] = '{"symbol_start", "symbol_middle", "symbol_end"};
string reset_position_names[6] = '{
    "idle", "channel", "data_first_third", "data_middle_third", "data_last_third", "output_drain"
};
string stall_names[3] = '{"below", "equal", "above"};
string prior_names[4] = '{"used", "older_dropped", "newer_alone", "timeout"};

// channel packet outcomes
localparam int CHANNEL_WHOLE = 0;
localparam int CHANNEL_EARLY_TLAST = 1;
localparam int CHANNEL_LATE_TLAST = 2;
localparam int CHANNEL_GROUP_MISMATCH = 3;
string channel_outcome_names[4] = '{"whole", "early_tlast", "late_tlast", "group_mismatch"};

// sampled values
int cov_streams;
int cov_antennas;
int cov_mod;
int cov_norm;
int cov_mode;
int cov_event;
int cov_overrun_position;
int cov_reset_position;
int cov_stall;
int cov_prior;
int cov_channel_antennas;
int cov_channel_outcome;
int cov_qr_mode;

covergroup bb_cg_shape;
  antennas: coverpoint cov_antennas {bins rx4 = {4}; bins rx8 = {8};}
  streams: coverpoint cov_streams {bins s1 = {1}; bins s2 = {2}; bins s3 = {3}; bins s4 = {4};}
  modulation: coverpoint cov_mod {
    bins qpsk = {0}; bins qam16 = {1}; bins qam64 = {2}; bins qam256 = {3}; bins qam1024 = {4};
    bins qam4096 = {5};
  }
  shape_x_modulation: cross antennas, streams, modulation;
endgroup

covergroup bb_cg_qr_mode;
  qr_mode: coverpoint cov_qr_mode {bins zf = {0}; bins mmse = {1};}
  antennas: coverpoint cov_antennas {bins rx4 = {4}; bins rx8 = {8};}
  streams: coverpoint cov_streams {bins s1 = {1}; bins s2 = {2}; bins s3 = {3}; bins s4 = {4};}
  qr_mode_x_shape: cross qr_mode, antennas, streams;
endgroup

covergroup bb_cg_settings;
  norm: coverpoint cov_norm {bins l2 = {0}; bins linf = {1};}
  llr_mode: coverpoint cov_mode {bins aposteriori = {0}; bins extrinsic = {1};}
  norm_x_llr_mode: cross norm, llr_mode;
endgroup

covergroup bb_cg_event;
  event_code: coverpoint cov_event {
    bins not_ready = {0}; bins framing_drop = {1}; bins channel_drop = {2};
    bins deadline_miss = {3}; bins index_error = {4}; bins channel_length = {5};
    bins apriori_error = {6}; bins overrun = {7}; bins queue_overflow = {8};
    bins desc_invalid = {9}; bins packet_skipped = {10};
  }
endgroup

covergroup bb_cg_overrun;
  overrun_position: coverpoint cov_overrun_position {
    bins symbol_start = {0}; bins symbol_middle = {1}; bins symbol_end = {2};
  }
endgroup

covergroup bb_cg_reset;
  reset_position: coverpoint cov_reset_position {
    bins idle = {0}; bins channel = {1}; bins data_first_third = {2};
    bins data_middle_third = {3}; bins data_last_third = {4}; bins output_drain = {5};
  }
endgroup

covergroup bb_cg_stall;
  stall_length: coverpoint cov_stall {bins below = {0}; bins equal = {1}; bins above = {2};}
endgroup

covergroup bb_cg_prior;
  apriori_outcome: coverpoint cov_prior {
    bins used = {0}; bins older_dropped = {1}; bins newer_alone = {2}; bins timeout = {3};
  }
endgroup

covergroup bb_cg_channel;
  antennas: coverpoint cov_channel_antennas {bins rx4 = {4}; bins rx8 = {8};}
  channel_length: coverpoint cov_channel_outcome {
    bins early_tlast = {CHANNEL_EARLY_TLAST}; bins late_tlast = {CHANNEL_LATE_TLAST};
    bins group_mismatch = {CHANNEL_GROUP_MISMATCH};
  }
  channel_length_x_antennas: cross antennas, channel_length;
endgroup

bb_cg_shape cg_shape = new();
bb_cg_qr_mode cg_qr_mode = new();
bb_cg_settings cg_settings = new();
bb_cg_event cg_event = new();
bb_cg_overrun cg_overrun = new();
bb_cg_reset cg_reset = new();
bb_cg_stall cg_stall = new();
bb_cg_prior cg_prior = new();
bb_cg_channel cg_channel = new();

// The bin name is built with if and else, because Verilator pads the arms
// of a ?: between string literals to one width.
function automatic string settings_bin(input bit norm_linf, input bit extrinsic);
  string name;
  if (norm_linf) name = "linf_";
  else name = "l2_";
  if (extrinsic) name = {name, "extrinsic"};
  else name = {name, "aposteriori"};
  return name;
endfunction

function automatic string qr_mode_bin(input bit mmse, input int n_rx, input int n_s);
  string name;
  if (mmse) name = "mmse";
  else name = "zf";
  return $sformatf("%s_%0dx%0d", name, n_rx, n_s);
endfunction

function automatic void cover_declare_shapes();
  for (int rx = 4; rx <= 8; rx += 4)
    for (int n = 1; n <= 4; n++)
      foreach (mod_names[m])
        cover_table.declare("shape_x_modulation", $sformatf("%0dx%0d_%s", rx, n, mod_names[m]));
  for (int mmse = 0; mmse < 2; mmse++)
    for (int rx = 4; rx <= 8; rx += 4)
      for (int n = 1; n <= 4; n++) cover_table.declare("qr_mode_x_shape", qr_mode_bin(mmse, rx, n));
  cover_shapes_active = 1'b1;
endfunction

function automatic void cover_declare();
  cover_declare_shapes();
  for (int norm = 0; norm < 2; norm++)
    for (int mode = 0; mode < 2; mode++) cover_table.declare("norm_x_llr_mode", settings_bin(norm, mode));
  foreach (event_names[n]) cover_table.declare("event_code", event_names[n]);
  foreach (overrun_position_names[k]) cover_table.declare("overrun_position", overrun_position_names[k]);
  foreach (reset_position_names[k]) cover_table.declare("reset_position", reset_position_names[k]);
  foreach (stall_names[k]) cover_table.declare("stall_length", stall_names[k]);
  foreach (prior_names[k]) cover_table.declare("apriori_outcome", prior_names[k]);
  cover_active = 1'b1;
endfunction

// Tests that send a channel of the wrong length report these bins alone.
function automatic void cover_declare_channel();
  for (int rx = 4; rx <= 8; rx += 4)
    for (int outcome = CHANNEL_EARLY_TLAST; outcome <= CHANNEL_GROUP_MISMATCH; outcome++)
      cover_table.declare("channel_length_x_antennas",
                          $sformatf("rx%0d_%s", rx, channel_outcome_names[outcome]));
  cover_channel_active = 1'b1;
endfunction

function automatic void cover_shape(input int n_s, input int mod, input int n_rx);
  cov_antennas = n_rx;
  cov_streams  = n_s;
  cov_mod      = mod;
  cg_shape.sample();
  cover_table.hit("shape_x_modulation", $sformatf("%0dx%0d_%s", n_rx, n_s, mod_names[mod]));
endfunction

// once per detected packet
function automatic void cover_qr_mode(input int n_s, input int n_rx, input bit mmse);
  cov_antennas = n_rx;
  cov_streams  = n_s;
  cov_qr_mode  = mmse;
  cg_qr_mode.sample();
  cover_table.hit("qr_mode_x_shape", qr_mode_bin(mmse, n_rx, n_s));
endfunction

function automatic void cover_settings(input bit norm_linf, input bit extrinsic);
  cov_norm = norm_linf;
  cov_mode = extrinsic;
  cg_settings.sample();
  cover_table.hit("norm_x_llr_mode", settings_bin(norm_linf, extrinsic));
endfunction

function automatic void cover_event(input int code);
  cov_event = code;
  cg_event.sample();
  cover_table.hit("event_code", event_names[code]);
endfunction

function automatic void cover_overrun(input int position);
  cov_overrun_position = position;
  cg_overrun.sample();
  cover_table.hit("overrun_position", overrun_position_names[position]);
endfunction

function automatic void cover_reset(input int position);
  cov_reset_position = position;
  cg_reset.sample();
  cover_table.hit("reset_position", reset_position_names[position]);
endfunction

function automatic void cover_stall(input int length);
  cov_stall = (length < 64) ? 0 : (length == 64) ? 1 : 2;
  cg_stall.sample();
  cover_table.hit("stall_length", stall_names[cov_stall]);
endfunction

function automatic void cover_prior(input int outcome);
  cov_prior = outcome;
  cg_prior.sample();
  cover_table.hit("apriori_outcome", prior_names[outcome]);
endfunction

// Outcome of a channel packet from the beats sent and its descriptor. The
// first fault decides: a beat in the wrong group, a TLAST before beat N - 1,
// or beat N - 1 without TLAST. Returns -1 for beats that start no packet or
// never reach TLAST.
function automatic int channel_outcome(input bb_desc_t desc, input bb_beat beats[$]);
  int total;
  total = int'(desc.n_streams) * int'(desc.n_sc) * int'(desc.n_rx) / 4;
  foreach (beats[n]) begin
    bb_chan_user_t user;
    bit group;
    user  = bb_chan_user_t'(beats[n].user[$bits(bb_chan_user_t)-1:0]);
    group = (desc.n_rx == BB_NRX_8) && (n % 2 == 1);
    if (n == 0 && (user.group || user.column != 0 || user.subcarrier != 0)) return -1;
    if (user.group != group) return CHANNEL_GROUP_MISMATCH;
    if (n == total - 1) return beats[n].last ? CHANNEL_WHOLE : CHANNEL_LATE_TLAST;
    if (beats[n].last) return CHANNEL_EARLY_TLAST;
  end
  return -1;
endfunction

function automatic string channel_outcome_name(input bb_desc_t desc, input bb_beat beats[$]);
  int outcome;
  outcome = channel_outcome(desc, beats);
  if (outcome < 0) return "none";
  return channel_outcome_names[outcome];
endfunction

// Call once the test has seen the packet's CHANNEL_LENGTH.
function automatic void cover_channel_length(input bb_desc_t desc, input bb_beat beats[$]);
  int outcome;
  outcome = channel_outcome(desc, beats);
  if (outcome < 0) begin
    fail($sformatf("channel of packet %0d starts no packet or has no TLAST", desc.pkt_id));
    return;
  end
  if (outcome == CHANNEL_WHOLE) return;
  cov_channel_antennas = int'(desc.n_rx);
  cov_channel_outcome  = outcome;
  cg_channel.sample();
  cover_table.hit("channel_length_x_antennas",
                  $sformatf("rx%0d_%s", desc.n_rx, channel_outcome_names[outcome]));
endfunction

// In the simulator the report also comes out of a run that ends in $fatal,
// where Verilator aborts without running final blocks.
final if (cover_active || cover_shapes_active || cover_channel_active) cover_table.report();
