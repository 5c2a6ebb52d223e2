// Corner-case tests on packets from dv/tests/cases, included in the testbench module

typedef struct {
  string       name;
  bb_desc_t    desc;
  logic [31:0] settings;
  int          first_chan;
  int          first_vector;
  int          first_prior;
  int          priors;
} corner_packet_t;

corner_packet_t corner_packets [$];
bb_beat         corner_chan    [$];
bb_beat         corner_vectors [$];
bb_beat         corner_priors  [$];

// channel and vectors by packet id, for the best-path check
logic [BB_STREAMS*BB_ANTENNAS*32-1:0] corner_h       [int];
logic [BB_ANTENNAS*32-1:0]            corner_y       [longint];
logic [BB_LLR_BITS-1:0]               corner_prior   [longint];
logic [31:0]                          corner_setting [int];
bb_desc_t                             corner_desc    [int];

localparam int unsigned STREAM_BITS = BB_SLOTS_PER_STREAM * BB_LLR_W;

function automatic longint clamp_ytil(input longint value);
  longint high;
  high = (longint'(1) <<< (BB_RES_W - 1)) - 1;
  if (value > high) return high;
  if (value < -high - 1) return -high - 1;
  return value;
endfunction

// figures of the best-path check
longint corner_checked;
longint corner_llrs;
longint corner_extrinsic;
longint corner_ties[2];
longint corner_midpoints;
longint corner_outer_midpoints;
longint corner_centres;
longint corner_points;
longint corner_zero_diag[BB_STREAMS];
longint corner_saturated_ytil;
longint corner_saturated_keys;
int     corner_orders[int];

function automatic int corner_channel_key(input int unsigned id, input int unsigned sc);
  return int'(id) * 4096 + int'(sc);
endfunction

function automatic longint corner_vector_key(input int unsigned id, input int unsigned sym,
                                             input int unsigned sc);
  return (longint'(id) * 4096 + longint'(sym)) * 4096 + longint'(sc);
endfunction

function automatic logic [31:0] corner_entry(input int re, input int im);
  return {16'(im), 16'(re)};
endfunction

// Case file: "packet name n_sc n_sym n_s mod0..mod3 g g_exp settings n_rx
// qr_mode", the h lines by subcarrier and column, the y lines by symbol and
// subcarrier, then "end". Files from before the exponent leave g_exp out,
// which reads as 0, files from before the antenna count leave n_rx out, which
// reads as 4, and zero-forcing packets may leave qr_mode out.
// An h line holds re im of the N_rx antennas and is sent as N_rx / 4 beats. A
// y line holds re im of four or eight antennas. Entries of absent antennas go
// to the port as written, and the block must ignore them. An "a" line after a
// y line flags that vector and gives its a-priori beat.
task automatic corner_load(input string path);
  int fd;
  string line;
  string kind;
  corner_packet_t p;
  int n_sc;
  int n_sym;
  int n_s;
  int mods[BB_STREAMS];
  int g;
  int g_exp;
  int n_rx;
  int qr_mode;
  int h_lines;
  int y_lines;
  bit open;
  int line_number;

  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open the case file %s", path));
    return;
  end
  open        = 1'b0;
  line_number = 0;
  while ($fgets(line, fd) > 0) begin
    int sc;
    int col;
    int sym;
    int parts[16];
    string tokens[$];
    line_number++;
    if (line.len() < 2 || line[0] == "#") continue;
    void'($sscanf(line, "%s", kind));

    if (kind == "packet") begin
      if (open) fail($sformatf("%s:%0d: packet inside packet %s", path, line_number, p.name));
      corner_split(line, tokens);
      g_exp   = 0;
      n_rx    = 4;
      qr_mode = 0;
      if (tokens.size() == 14) begin
        if ($sscanf(line, "packet %s %d %d %d %d %d %d %d %d %d %h %d %d", p.name, n_sc, n_sym,
                    n_s, mods[0], mods[1], mods[2], mods[3], g, g_exp, p.settings, n_rx,
                    qr_mode) != 13 || (n_rx != 4 && n_rx != 8) || (qr_mode != 0 && qr_mode != 1)) begin
          fail($sformatf("%s:%0d: bad packet line", path, line_number));
          break;
        end
      end else if (tokens.size() == 13) begin
        if ($sscanf(line, "packet %s %d %d %d %d %d %d %d %d %d %h %d", p.name, n_sc, n_sym, n_s,
                    mods[0], mods[1], mods[2], mods[3], g, g_exp, p.settings, n_rx) != 12 ||
            (n_rx != 4 && n_rx != 8)) begin
          fail($sformatf("%s:%0d: bad packet line", path, line_number));
          break;
        end
      end else if (tokens.size() == 12) begin
        if ($sscanf(line, "packet %s %d %d %d %d %d %d %d %d %d %h", p.name, n_sc, n_sym, n_s,
                    mods[0], mods[1], mods[2], mods[3], g, g_exp, p.settings) != 11) begin
          fail($sformatf("%s:%0d: bad packet line", path, line_number));
          break;
        end
      end else if (tokens.size() != 11 ||
                   $sscanf(line, "packet %s %d %d %d %d %d %d %d %d %h", p.name, n_sc, n_sym, n_s,
                           mods[0], mods[1], mods[2], mods[3], g, p.settings) != 10) begin
        fail($sformatf("%s:%0d: bad packet line", path, line_number));
        break;
      end
      p.desc           = '0;
      p.desc.pkt_id    = next_id[BB_PKT_W-1:0];
      p.desc.n_sc      = n_sc[BB_NSC_W-1:0];
      p.desc.n_sym     = n_sym[BB_NSYM_W-1:0];
      p.desc.n_streams = n_s[2:0];
      p.desc.n_rx      = n_rx[BB_NRX_W-1:0];
      p.desc.qr_mmse   = qr_mode[0];
      for (int j = 0; j < BB_STREAMS; j++) p.desc.mods[j] = mods[j][BB_MOD_W-1:0];
      p.desc.g        = g[BB_G_W-1:0];
      p.desc.g_exp    = g_exp[BB_G_EXP_W-1:0];
      p.desc.deadline = '1;
      p.first_chan    = corner_chan.size();
      p.first_vector  = corner_vectors.size();
      p.first_prior   = corner_priors.size();
      p.priors        = 0;
      next_id         = (next_id + 1) % 256;
      corner_setting[int'(p.desc.pkt_id)] = p.settings;
      corner_desc[int'(p.desc.pkt_id)]    = p.desc;
      h_lines         = 0;
      y_lines         = 0;
      open            = 1'b1;

    end else if (kind == "h") begin
      int key;
      corner_split(line, tokens);
      if (!open || !corner_numbers(tokens, 2 * n_rx, sc, col, parts) ||
          sc != h_lines / n_s || col != h_lines % n_s) begin
        fail($sformatf("%s:%0d: bad or misplaced h line", path, line_number));
        break;
      end
      key = corner_channel_key(p.desc.pkt_id, sc);
      if (!corner_h.exists(key)) corner_h[key] = '0;
      for (int i = 0; i < n_rx; i++)
        corner_h[key][32*(BB_ANTENNAS*col+i)+:32] = corner_entry(parts[2*i], parts[2*i+1]);
      for (int group = 0; group < n_rx / 4; group++) begin
        bb_beat b;
        bb_chan_user_t u;
        b      = new;
        b.data = '0;
        for (int entry = 0; entry < BB_BEAT_ENTRIES; entry++)
          b.data[32*entry+:32] = corner_entry(parts[2*(4*group+entry)], parts[2*(4*group+entry)+1]);
        u.group      = group[0];
        u.pkt_id     = p.desc.pkt_id;
        u.column     = col[1:0];
        u.subcarrier = sc[BB_SC_W-1:0];
        b.user       = 33'(u);
        b.last       = (h_lines == n_sc * n_s - 1) && (group == n_rx / 4 - 1);
        corner_chan.push_back(b);
      end
      h_lines++;

    end else if (kind == "y") begin
      bb_beat b;
      bb_rx_user_t u;
      int entries;
      corner_split(line, tokens);
      entries = (tokens.size() == 3 + 2 * BB_ANTENNAS) ? BB_ANTENNAS : 4;
      if (!open || entries < n_rx || !corner_numbers(tokens, 2 * entries, sym, sc, parts) ||
          h_lines != n_sc * n_s || sym != y_lines / n_sc || sc != y_lines % n_sc) begin
        fail($sformatf("%s:%0d: bad or misplaced y line", path, line_number));
        break;
      end
      b      = new;
      b.data = '0;
      for (int i = 0; i < entries; i++)
        b.data[32*i+:32] = corner_entry(parts[2*i], parts[2*i+1]);
      corner_y[corner_vector_key(p.desc.pkt_id, sym, sc)] = b.data[BB_ANTENNAS*32-1:0];
      u.apriori    = 1'b0;
      u.pkt_id     = p.desc.pkt_id;
      u.symbol     = sym[BB_SYM_W-1:0];
      u.subcarrier = sc[BB_SC_W-1:0];
      b.user       = 33'(u);
      b.last       = (sc == n_sc - 1);
      corner_vectors.push_back(b);
      y_lines++;

    end else if (kind == "a") begin
      bb_beat b;
      bb_prior_user_t u;
      bb_rx_user_t flagged;
      int value;
      corner_split(line, tokens);
      if (!open || y_lines == 0 || tokens.size() != 3 + BB_SLOTS ||
          $sscanf(tokens[1], "%d", sym) != 1 || $sscanf(tokens[2], "%d", sc) != 1 ||
          sym != (y_lines - 1) / n_sc || sc != (y_lines - 1) % n_sc) begin
        fail($sformatf("%s:%0d: bad or misplaced a line", path, line_number));
        break;
      end
      b      = new;
      b.data = '0;
      for (int slot = 0; slot < BB_SLOTS; slot++) begin
        if ($sscanf(tokens[3+slot], "%d", value) != 1 || value < -128 || value > 127)
          fail($sformatf("%s:%0d: bad a-priori LLR '%s'", path, line_number, tokens[3+slot]));
        b.data[8*slot+:8] = 8'(value);
      end
      corner_prior[corner_vector_key(p.desc.pkt_id, sym, sc)] = b.data;
      u.pkt_id     = p.desc.pkt_id;
      u.symbol     = sym[BB_SYM_W-1:0];
      u.subcarrier = sc[BB_SC_W-1:0];
      b.user       = 33'(u);
      b.last       = 1'b0;
      corner_priors.push_back(b);
      flagged         = bb_rx_user_t'(corner_vectors[$].user);
      flagged.apriori = 1'b1;
      corner_vectors[$].user = 33'(flagged);
      p.priors++;

    end else if (kind == "end") begin
      if (!open || h_lines != n_sc * n_s || y_lines != n_sc * n_sym)
        fail($sformatf("%s:%0d: packet %s has %0d h and %0d y lines", path, line_number, p.name,
                       h_lines, y_lines));
      corner_packets.push_back(p);
      open = 1'b0;

    end else begin
      fail($sformatf("%s:%0d: unknown line '%s'", path, line_number, kind));
      break;
    end
  end
  $fclose(fd);
  if (open) fail($sformatf("%s ends inside packet %s", path, p.name));
  if (corner_packets.size() == 0) fail($sformatf("%s holds no packet", path));
  $display("%s: %0d packets, %0d channel beats, %0d vectors, %0d a-priori beats", path,
           corner_packets.size(), corner_chan.size(), corner_vectors.size(), corner_priors.size());
endtask

// The two indices and count sample parts of an h or y line, each within 16 bits
function automatic bit corner_numbers(input string tokens[$], input int count, output int first,
                                      output int second, output int parts[16]);
  if (tokens.size() != 3 + count) return 1'b0;
  if ($sscanf(tokens[1], "%d", first) != 1 || $sscanf(tokens[2], "%d", second) != 1) return 1'b0;
  for (int n = 0; n < 16; n++) parts[n] = 0;
  for (int n = 0; n < count; n++)
    if ($sscanf(tokens[3+n], "%d", parts[n]) != 1 || parts[n] < -32768 || parts[n] > 32767)
      return 1'b0;
  return 1'b1;
endfunction

// The separators are byte codes, because the simulator reads the literal
// "\r" as the letter r and would split a name at it.
function automatic void corner_split(input string line, output string tokens[$]);
  string token;
  token = "";
  tokens.delete();
  for (int n = 0; n < line.len(); n++) begin
    if (line[n] == 8'h20 || line[n] == 8'h09 || line[n] == 8'h0A || line[n] == 8'h0D) begin
      if (token.len() > 0) tokens.push_back(token);
      token = "";
    end else begin
      token = {token, line.substr(n, n)};
    end
  end
  if (token.len() > 0) tokens.push_back(token);
endfunction

task automatic corner_load_named(input string name);
  string path;
  if (!$value$plusargs("CASES=%s", path)) path = {"dv/tests/cases/corner_", name, ".txt"};
  corner_load(path);
endtask

function automatic int corner_chan_count(input int index);
  return int'(corner_packets[index].desc.n_sc) * int'(corner_packets[index].desc.n_streams) *
      int'(corner_packets[index].desc.n_rx) / 4;
endfunction

function automatic int corner_vector_count(input int index);
  return int'(corner_packets[index].desc.n_sc) * int'(corner_packets[index].desc.n_sym);
endfunction

// settings, descriptor and channel of one packet; returns the cycle from which
// its channel is READY
task automatic corner_send_channel(input int index, input bb_pace pace, output longint ready,
                                   input longint at_cycle = -1);
  corner_packet_t p;
  bit accepted;
  int k;
  longint last_beat;
  p = corner_packets[index];
  write_settings(p.settings);
  push_desc(p.desc, accepted);
  require(accepted, $sformatf("%s: the model refused the descriptor", p.name));
  k = chan_tlast_cycles.size();
  for (int n = 0; n < corner_chan_count(index); n++) begin
    corner_chan[p.first_chan+n].gap      = pace.next_gap(rng);
    corner_chan[p.first_chan+n].at_cycle = (n == 0) ? at_cycle : -1;
    u_chan_src.push(corner_chan[p.first_chan+n]);
  end
  wait_chan_last(k, last_beat);
  ready = last_beat + 2 * longint'(p.desc.n_sc) + 200;
endtask

task automatic corner_send_vectors(input int index, input bb_pace pace, input longint at_cycle);
  corner_packet_t p;
  p = corner_packets[index];
  for (int n = 0; n < corner_vector_count(index); n++) begin
    corner_vectors[p.first_vector+n].gap      = pace.next_gap(rng);
    corner_vectors[p.first_vector+n].at_cycle = (n == 0) ? at_cycle : -1;
    u_rx_src.push(corner_vectors[p.first_vector+n]);
  end
  for (int n = 0; n < p.priors; n++) begin
    corner_priors[p.first_prior+n].gap = 0;
    u_prior_src.push(corner_priors[p.first_prior+n]);
  end
endtask

// Every packet of the file in turn. The next packet's channel goes in while
// the data of the one before is detected.
task automatic corner_run_all(input bb_pace chan, input bb_pace rx);
  foreach (corner_packets[n]) begin
    longint ready;
    corner_send_channel(n, chan, ready);
    corner_send_vectors(n, rx, ready);
  end
  drain();
endtask

// Best-path check of one data beat. The model's rotation and lane run on
// the vector again with the row the block wrote, and the model's stage lists
// give every path of the final list.
// Each LLR must carry the sign of entry 0's bit, and an exact key tie with
// the counter-hypothesis must give magnitude 1. An extrinsic LLR has La taken
// off, so with an a-priori beat it is left to the bit-exact comparison.
task automatic corner_check_beat(input logic [BB_LLR_BITS-1:0] data, input bb_llr_user_t user);
  bb_chan_row_t row;
  bit [$bits(bb_chan_row_t)-1:0] row_bits;
  bb_vec_t vector;
  bit [$bits(bb_lane_req_t)-1:0] lane_bits;
  bb_lane_req_t lane_request;
  bit [$bits(bb_lane_rsp_t)-1:0] response_bits;
  bb_lane_rsp_t response;
  bit [16*$bits(bb_surv_rec_t)-1:0] records[1:BB_ROWS];
  bit [16*41-1:0] metrics[1:BB_ROWS];
  int count;
  int unsigned path[16][BB_ROWS];
  int unsigned key[16];
  bb_desc_t desc;
  logic [31:0] settings;
  int channel_key;
  longint vector_key;
  int order;
  longint t_high;
  longint t_low;

  channel_key = corner_channel_key(user.pkt_id, user.subcarrier);
  vector_key  = corner_vector_key(user.pkt_id, user.symbol, user.subcarrier);
  if (!corner_desc.exists(int'(user.pkt_id)) || !corner_h.exists(channel_key) ||
      !corner_y.exists(vector_key)) begin
    fail($sformatf("best path: no stimulus for pkt %0d sym %0d sc %0d", user.pkt_id, user.symbol,
                   user.subcarrier));
    return;
  end
  desc     = corner_desc[int'(user.pkt_id)];
  settings = corner_setting[int'(user.pkt_id)];

  // model chain on the written row
  if (!written_row(user.pkt_id, user.subcarrier, row)) return;
  row_bits                     = row;
  vector                       = '0;
  vector.y                     = corner_y[vector_key];
  for (int i = int'(desc.n_rx); i < BB_ANTENNAS; i++) vector.y[i] = '0;
  vector.prior                 = corner_prior.exists(vector_key) ? corner_prior[vector_key] : '0;
  vector.meta.flags.apriori_used = corner_prior.exists(vector_key);
  vector.meta.subcarrier       = user.subcarrier;
  vector.meta.symbol           = user.symbol;
  vector.meta.pkt_id           = user.pkt_id;
  vector.settings.norm_linf    = settings[0];
  vector.settings.llr_extrinsic = settings[1];
  vector.settings.llr_shift    = settings[7:4];
  vector.settings.clip         = settings[14:8];
  vector.settings.apriori_scale = settings[18:16];
  vector.n_streams             = desc.n_streams;
  vector.g                     = desc.g;
  vector.g_exp                 = desc.g_exp;
  vector.read_en               = 1'b1;
  bb_model_rotate(vector, row_bits, lane_bits);
  bb_model_lane(lane_bits, response_bits);
  lane_request = bb_lane_req_t'(lane_bits);
  response     = bb_lane_rsp_t'(response_bits);
  if (response.llr !== data)
    fail($sformatf("best path: pkt %0d sym %0d sc %0d, the model's lane gives %h", user.pkt_id,
                   user.symbol, user.subcarrier, response.llr));

  // paths of the final list
  for (int t = 1; t <= BB_ROWS; t++) count = bb_model_lane_stage(t, records[t], metrics[t]);
  for (int e = 0; e < count; e++) begin
    int index;
    index  = e;
    key[e] = metrics[BB_ROWS][41*e+:20] + metrics[BB_ROWS][41*e+20+:20];
    if (key[e] > 20'hFFFFF) key[e] = 20'hFFFFF;
    if (key[e] == 20'hFFFFF) corner_saturated_keys++;
    for (int t = BB_ROWS; t >= 1; t--) begin
      bb_surv_rec_t record;
      record             = bb_surv_rec_t'(records[t][$bits(bb_surv_rec_t)*index+:$bits(bb_surv_rec_t)]);
      path[e][BB_ROWS-t] = record.symbol;
      index              = int'(record.parent);
    end
  end

  // Sorted order and saturated residuals. y~ counts as clamped where t was
  // clamped to 16 bits or y~ itself to 22 bits, which only a large exponent reaches.
  t_high = clamp_ytil((longint'(32767) * longint'(desc.g) + (64'sd1 <<< (11 - desc.g_exp)))
                      >>> (12 - desc.g_exp));
  t_low  = clamp_ytil((longint'(-32768) * longint'(desc.g) + (64'sd1 <<< (11 - desc.g_exp)))
                      >>> (12 - desc.g_exp));
  order  = 0;
  for (int k = 0; k < BB_STREAMS; k++) order = order * 4 + int'(row.perm[k]);
  if (!corner_orders.exists(order)) corner_orders[order] = 0;
  corner_orders[order]++;
  for (int rho = 0; rho < 2 * int'(desc.n_streams); rho++) begin
    int ytil;
    int r;
    ytil = int'($signed(lane_request.ytil[rho]));
    r    = int'($signed(row.r_diag[rho/2]));
    if (ytil >= t_high || ytil <= t_low) corner_saturated_ytil++;
    if (r > 0 && ytil % r == 0) begin
      int multiple;
      int unsigned m;
      multiple = ytil / r;
      m        = bb_bits_per_axis(row.mods[rho/2]);
      if (multiple % 2 == 0) corner_midpoints++;
      else corner_points++;
      if (multiple == (1 << m) - 2 || multiple == 2 - (1 << m)) corner_outer_midpoints++;
      if (multiple == 0) corner_centres++;
    end
  end

  // signs, ties and zero diagonals
  corner_checked++;
  for (int k = 0; k < int'(desc.n_streams); k++) begin
    int unsigned m;
    int u;
    m = bb_bits_per_axis(row.mods[k]);
    u = int'(row.perm[k]);
    if (row.zero_diag[k]) begin
      corner_zero_diag[k]++;
      if (data[STREAM_BITS*u+:STREAM_BITS] !== '0)
        fail($sformatf("pkt %0d sym %0d sc %0d: user %0d has a zero diagonal but LLRs %h",
                       user.pkt_id, user.symbol, user.subcarrier, u,
                       data[STREAM_BITS*u+:STREAM_BITS]));
      continue;
    end
    for (int unsigned b = 0; b < 2 * m; b++) begin
      int rho;
      int unsigned label;
      bit own;
      int llr;
      int counter;
      rho     = 2 * k + ((b >= m) ? 1 : 0);
      label   = b % m;
      own     = label_bit(2 * int'(path[0][rho]) - int'((1 << m) - 1), m, label);
      llr     = int'($signed(data[8*(BB_SLOTS_PER_STREAM*u+int'(b))+:8]));
      counter = -1;
      for (int e = 1; e < count && counter < 0; e++)
        if (label_bit(2 * int'(path[e][rho]) - int'((1 << m) - 1), m, label) != own) counter = e;
      if (settings[1] && corner_prior.exists(vector_key)) begin
        corner_extrinsic++;
        continue;
      end
      corner_llrs++;
      if (own ? (llr >= 0) : (llr <= 0))
        fail($sformatf("pkt %0d sym %0d sc %0d slot %0d: LLR %0d, best path bit %0b",
                       user.pkt_id, user.symbol, user.subcarrier, BB_SLOTS_PER_STREAM * u + int'(b), llr, own));
      if (counter > 0 && key[counter] == key[0]) begin
        corner_ties[settings[0]]++;
        if (llr != 1 && llr != -1)
          fail($sformatf("pkt %0d sym %0d sc %0d slot %0d: exact tie gives LLR %0d",
                         user.pkt_id, user.symbol, user.subcarrier, BB_SLOTS_PER_STREAM * u + int'(b), llr));
      end
    end
  end
endtask

// Runs alongside the monitor. Without an a-priori beat the extrinsic LLR
// equals the a-posteriori one, so the check holds in both modes.
task automatic corner_watch();
  forever begin
    @(negedge clk);
    if (!in_reset && llr_tvalid && llr_tready && !llr_tuser[32]) begin
      bb_llr_user_t user;
      user = bb_llr_user_t'(llr_tuser);
      if (!user.flags.not_ready && !user.flags.index_err) corner_check_beat(llr_tdata, user);
    end
  end
endtask

task automatic corner_start(input string name);
  corner_begin();
  corner_load_named(name);
endtask

// figures cleared and the best-path check running, for packets from a file
// or from the bench's own generator
task automatic corner_begin();
  corner_checked        = 0;
  corner_llrs           = 0;
  corner_extrinsic      = 0;
  corner_ties           = '{0, 0};
  corner_midpoints      = 0;
  corner_outer_midpoints = 0;
  corner_centres        = 0;
  corner_points         = 0;
  corner_zero_diag      = '{0, 0, 0, 0};
  corner_saturated_ytil = 0;
  corner_saturated_keys = 0;
  corner_orders.delete();
  fork
    corner_watch();
  join_none
endtask

task automatic corner_finish(input string name);
  longint vectors;
  vectors = 0;
  foreach (corner_packets[n]) vectors += corner_vector_count(n);
  $display("figures: best path checked on %0d vectors, %0d LLRs, exact ties %0d (l2) %0d (l-inf)",
           corner_checked, corner_llrs, corner_ties[0], corner_ties[1]);
  if (corner_extrinsic > 0)
    $display("figures: %0d extrinsic LLRs with a-priori input left to the scoreboard",
             corner_extrinsic);
  $display("figures: zero diagonals at sorted positions 0..3: %0d %0d %0d %0d",
           corner_zero_diag[0], corner_zero_diag[1], corner_zero_diag[2], corner_zero_diag[3]);
  $display("figures: y~ on a midpoint %0d, on a point %0d, clamped %0d, saturated final keys %0d",
           corner_midpoints, corner_points, corner_saturated_ytil, corner_saturated_keys);
  $display("figures: y~ on the midpoint next to an outer point %0d, at the centre %0d",
           corner_outer_midpoints, corner_centres);
  $display("figures: %0d sorted orders", corner_orders.num());
  expect_no_not_ready(name);
  require(sb.ready_out == vectors && corner_checked == vectors, $sformatf(
          "%s: %0d ready and %0d checked of %0d vectors", name, sb.ready_out, corner_checked,
          vectors));
  require(sb.apriori_used_out == corner_priors.size() && sb.apriori_err_out == 0, $sformatf(
          "%s: %0d vectors joined with a-priori beats of %0d", name, sb.apriori_used_out,
          corner_priors.size()));
endtask

// zero columns and rank-deficient channels, zero diagonal at every sorted position
task automatic test_rank_deficient();
  corner_start("rank_deficient");
  corner_run_all(chan_pace(), line_pace());
  corner_finish("rank_deficient");
  for (int k = 0; k < BB_STREAMS; k++)
    require(corner_zero_diag[k] > 0, $sformatf(
            "rank_deficient: no zero diagonal at sorted position %0d", k));
endtask

// full-scale channel, vectors and a-priori LLRs at g = 0xFFFF
task automatic test_saturation();
  corner_start("saturation");
  foreach (corner_packets[n])
    require(corner_packets[n].desc.g == 16'hFFFF, "saturation: g below its maximum");
  corner_run_all(chan_pace(), line_pace());
  corner_finish("saturation");
  require(corner_saturated_ytil > 0 && corner_saturated_keys > 0,
          "saturation: t was never clamped or no final key saturated");
endtask

// vectors on decision midpoints and on points, l2 and l-infinity
task automatic test_ties();
  corner_start("ties");
  corner_run_all(chan_pace(), line_pace());
  corner_finish("ties");
  require(corner_midpoints > 0 && corner_points > 0, "ties: no y~ on a midpoint or a point");
  require(corner_ties[0] > 0 && corner_ties[1] > 0, "ties: no exact LLR tie in one of the norms");
endtask

// 4x2 packet, then a multi-user 4x4 packet whose channel goes in during the
// first packet's data and whose data follows it without a gap, then a 4x4
// packet of QPSK and 4096-QAM users whose channel waits for a free bank
task automatic test_shape_switch();
  longint ready_first;
  longint ready_second;
  longint ready_third;
  int first_symbol;
  int last_symbol;
  int second_channel;
  corner_start("shape_switch");
  require(corner_packets.size() == 3 && corner_packets[0].desc.n_streams == 2 &&
              corner_packets[1].desc.n_streams == 4 && corner_packets[2].desc.n_streams == 4,
          "shape_switch: expected a 4x2 and two 4x4 packets");
  if (errors != 0) return;
  first_symbol = first_vector_cycle.size();
  last_symbol  = first_symbol + int'(corner_packets[0].desc.n_sym) - 1;
  require(rx_tlast_cycles.size() == first_symbol, "shape_switch: symbols counted before the test");
  second_channel = chan_tlast_cycles.size() + 1;
  corner_send_channel(0, chan_pace(), ready_first);
  corner_send_vectors(0, full_rate(), ready_first);
  corner_send_channel(1, full_rate(), ready_second, ready_first);
  corner_send_vectors(1, full_rate(), ready_second);
  corner_send_channel(2, full_rate(), ready_third, ready_second);
  corner_send_vectors(2, full_rate(), ready_third);
  drain();

  $display("4x2 data from %0d to %0d, 4x4 channel from %0d to %0d, 4x4 data from %0d",
           first_vector_cycle[first_symbol], rx_tlast_cycles[last_symbol], ready_first,
           chan_tlast_cycles[second_channel], first_vector_cycle[last_symbol+1]);
  corner_finish("shape_switch");
  require(chan_tlast_cycles[second_channel] < rx_tlast_cycles[last_symbol],
          "shape_switch: the 4x4 channel did not go in during the 4x2 data");
  require(first_vector_cycle[last_symbol+1] == rx_tlast_cycles[last_symbol] + 1,
          "shape_switch: the 4x4 data did not follow the 4x2 data directly");
  require(corner_orders.num() >= 8, "shape_switch: the sorted order hardly changed");
endtask
