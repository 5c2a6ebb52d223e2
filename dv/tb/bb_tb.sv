// Butterbur-MIMO top-level testbench
/* verilator lint_off WIDTHEXPAND */  // counts mix int and longint on purpose
/* verilator lint_off UNUSEDSIGNAL */  // model outputs and struct fields are read in part
/* verilator lint_off BLKSEQ */  // the monitor keeps its own state at the falling edge

module bb_tb
  import bb_pkg::*;
  import bb_tb_pkg::*;
#(
    parameter bb_cfg_t CFG = BB_CFG_PRODUCT
);

  // input cycle to output port with the buffer empty
  localparam int unsigned LATENCY = bb_latency(CFG);

  // register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_SETTINGS = 12'h008;
  localparam logic [11:0] REG_PRIOR_WAIT = 12'h00C;
  localparam logic [11:0] REG_TIME_LO = 12'h010;
  localparam logic [11:0] REG_TIME_HI = 12'h014;
  localparam logic [11:0] REG_TIME_LOAD_LO = 12'h018;
  localparam logic [11:0] REG_TIME_LOAD_HI = 12'h01C;
  localparam logic [11:0] REG_TIME_CMD = 12'h020;
  localparam logic [11:0] REG_DESC_ID = 12'h040;
  localparam logic [11:0] REG_DESC_NSC = 12'h044;
  localparam logic [11:0] REG_DESC_NSYM = 12'h048;
  localparam logic [11:0] REG_DESC_STREAMS = 12'h04C;
  localparam logic [11:0] REG_DESC_G = 12'h050;
  localparam logic [11:0] REG_DESC_DL_LO = 12'h054;
  localparam logic [11:0] REG_DESC_DL_HI = 12'h058;
  localparam logic [11:0] REG_DESC_NRX = 12'h05C;
  localparam logic [11:0] REG_DESC_PUSH = 12'h060;
  localparam logic [11:0] REG_QUEUE_STATUS = 12'h064;
  localparam logic [11:0] REG_STATUS = 12'h080;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h084;
  localparam logic [11:0] REG_LAST_EVENT = 12'h090;
  localparam logic [11:0] REG_COUNT0 = 12'h0A0;

  localparam logic [31:0] ID_VALUE = 32'h424D_0301;
  localparam logic [31:0] SETTINGS_RESET = 32'h0002_7F20;
  localparam logic [31:0] PRIOR_WAIT_RESET = 32'h0000_0100;

  // Clock and reset. The clock starts low at its declaration, so no falling
  // edge happens at time zero. With a random start state the monitors would
  // otherwise sample the block before the reset has reached it.
  logic         clk = 1'b0;
  logic         rst_n;

  // APB
  logic [ 11:0] paddr;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic         irq;

  // streams
  logic         chan_tvalid;
  logic         chan_tready;
  logic [127:0] chan_tdata;
  logic [ 22:0] chan_tuser;
  logic         chan_tlast;
  logic         rx_tvalid;
  logic         rx_tready;
  logic [255:0] rx_tdata;
  logic [ 32:0] rx_tuser;
  logic         rx_tlast;
  logic         prior_tvalid;
  logic         prior_tready;
  logic [BB_LLR_BITS-1:0] prior_tdata;
  logic [ 31:0] prior_tuser;
  logic         prior_tlast;
  logic         llr_tvalid;
  logic         llr_tready;
  logic [BB_LLR_BITS-1:0] llr_tdata;
  logic [103:0] llr_tuser;
  logic         llr_tlast;

  // A netlist has no CFG parameter, so BB_NETLIST names its top instead.
`ifdef BB_NETLIST
  `BB_NETLIST u_dut (
`else
  bb_mimo_top #(
      .CFG(CFG)
  ) u_dut (
`endif
      .clk                (clk),
      .rst_n              (rst_n),
      .paddr              (paddr),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (pprot),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .irq                (irq),
      .s_axis_chan_tvalid (chan_tvalid),
      .s_axis_chan_tready (chan_tready),
      .s_axis_chan_tdata  (chan_tdata),
      .s_axis_chan_tuser  (chan_tuser),
      .s_axis_chan_tlast  (chan_tlast),
      .s_axis_rx_tvalid   (rx_tvalid),
      .s_axis_rx_tready   (rx_tready),
      .s_axis_rx_tdata    (rx_tdata),
      .s_axis_rx_tuser    (rx_tuser),
      .s_axis_rx_tlast    (rx_tlast),
      .s_axis_prior_tvalid(prior_tvalid),
      .s_axis_prior_tready(prior_tready),
      .s_axis_prior_tdata (prior_tdata),
      .s_axis_prior_tuser (prior_tuser),
      .s_axis_prior_tlast (prior_tlast),
      .m_axis_llr_tvalid  (llr_tvalid),
      .m_axis_llr_tready  (llr_tready),
      .m_axis_llr_tdata   (llr_tdata),
      .m_axis_llr_tuser   (llr_tuser),
      .m_axis_llr_tlast   (llr_tlast)
  );

  always #1 clk = ~clk;

  // Our copy of the block's reset synchronizer and time base. The cycle
  // number is the time base value of the current cycle, read at the
  // falling edge, so a transfer seen there is stamped with it.
  logic   [1:0] sync;
  longint       cyc;
  longint       next_cycle;
  wire          in_reset = !sync[1];

  initial begin
    sync = 2'b00;
    cyc  = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync <= 2'b00;
    else sync <= {sync[0], 1'b1};
  end

  always @(posedge clk) cyc <= in_reset ? 0 : cyc + 1;

  always_comb begin
    if (!sync[0]) next_cycle = -1;
    else if (!sync[1]) next_cycle = 0;
    else next_cycle = cyc + 1;
  end

  // sources
  bb_tb_source #(
      .DATA_W(128),
      .USER_W(23)
  ) u_chan_src (
      .clk       (clk),
      .next_cycle(next_cycle),
      .tvalid    (chan_tvalid),
      .tready    (chan_tready),
      .tdata     (chan_tdata),
      .tuser     (chan_tuser),
      .tlast     (chan_tlast)
  );

  bb_tb_source #(
      .DATA_W(256),
      .USER_W(33)
  ) u_rx_src (
      .clk       (clk),
      .next_cycle(next_cycle),
      .tvalid    (rx_tvalid),
      .tready    (rx_tready),
      .tdata     (rx_tdata),
      .tuser     (rx_tuser),
      .tlast     (rx_tlast)
  );

  bb_tb_source #(
      .DATA_W(BB_LLR_BITS),
      .USER_W(32)
  ) u_prior_src (
      .clk       (clk),
      .next_cycle(next_cycle),
      .tvalid    (prior_tvalid),
      .tready    (prior_tready),
      .tdata     (prior_tdata),
      .tuser     (prior_tuser),
      .tlast     (prior_tlast)
  );

  // run state
  bb_rng           rng;
  bb_rng           sink_rng;
  bb_scoreboard    sb;
  string           test_name;
  longint unsigned seed;
  longint          watchdog_cycles;
  longint          max_cycles;
  longint          progress_cycle;
  bit              test_done;

  // decoder sink
  int unsigned     sink_ready_percent;
  longint          stall_start        [$];
  longint          stall_length       [$];

  always begin
    bit ready;
    @(negedge clk);
    ready = (sink_ready_percent >= 100) || (sink_rng.below(100) < sink_ready_percent);
    foreach (stall_start[k])
    if (next_cycle >= stall_start[k] && next_cycle < stall_start[k] + stall_length[k]) ready = 1'b0;
    @(posedge clk);
    llr_tready <= ready;
  end

  function automatic void add_stall(input longint start, input longint length);
    stall_start.push_back(start);
    stall_length.push_back(length);
  endfunction

  function automatic bit stalls_over();
    foreach (stall_start[k]) if (next_cycle < stall_start[k] + stall_length[k]) return 1'b0;
    return 1'b1;
  endfunction

  // host-side state the monitor keeps for the model
  logic        [ 63:0] time_staged;
  bit                  events_cleared;  // LAST_EVENT may outlive a cleared count and bit
  bb_desc_t            staged;
  int                  push_results      [        $];
  longint              status_base       [BB_EVENTS];
  bit                  status_sticky     [BB_EVENTS];
  logic        [ 31:0] irq_enable;
  longint              either_base;

  // transfers seen
  longint              chan_beats;
  longint              chan_tlast_cycles [        $];
  longint              chan_first_cycles [        $];  // first beat after a TLAST or reset
  bit                  chan_in_packet;
  longint              rx_tlast_cycles   [        $];
  longint              prior_beats;
  longint              first_vector_cycle[        $];
  bit                  rx_in_symbol;

  // output stream state
  bit                  out_hold;
  logic [BB_LLR_BITS-1:0] hold_data;
  logic        [103:0] hold_user;
  logic                hold_last;
  longint              out_first;
  bit                  was_reset;

  longint              framing_drops;
  longint              framing_drop_cycle;
  longint              vector_join_cycle;
  longint              vector_join_cycles[        $];
  int                  edge_counts       [BB_EVENTS];  // model counts in effect as the edge began
  bit          [  3:0] first_cycle_seen;  // APB access, a-priori, data, channel

  // The model leaves the readiness of some vectors open and counts NOT_READY
  // only for those it knows, so the beats that took the not-ready form where
  // it allowed both are added here.
  function automatic int model_events(input int code);
    int count;
    count = bb_model_events(code);
    if (code == BB_EV_NOT_READY && count >= 0) count += int'(sb.either_form - either_base);
    return count;
  endfunction

  // registers that answer without PSLVERR
  function automatic bit mapped(input logic [11:0] addr);
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    if (word <= REG_TIME_CMD || (word >= REG_DESC_ID && word <= REG_DESC_NRX)) return 1'b1;
    if (word == REG_DESC_PUSH || word == REG_QUEUE_STATUS || word == REG_STATUS) return 1'b1;
    if (word == REG_IRQ_ENABLE || word == REG_LAST_EVENT) return 1'b1;
    return word >= REG_COUNT0 && word < REG_COUNT0 + 12'(4 * BB_EVENTS);
  endfunction

  function automatic void host_write(input logic [11:0] addr, input logic [31:0] data);
    int result;
    case ({
      addr[11:2], 2'b00
    })
      REG_CTRL: begin
        // the model clears its own counts, STATUS keeps its bits
        if (data[1]) begin
          events_cleared = 1'b1;
          for (int n = 0; n < BB_EVENTS; n++) begin
            if (model_events(n) > status_base[n]) status_sticky[n] = 1'b1;
            status_base[n] = 0;
          end
          either_base = sb.either_form;
        end
        bb_model_enable(data);
      end
      REG_SETTINGS: begin
        bb_model_settings(data);
      end
      REG_PRIOR_WAIT: bb_model_prior_wait(data);
      REG_DESC_ID: staged.pkt_id = data[BB_PKT_W-1:0];
      REG_DESC_NSC: staged.n_sc = data[BB_NSC_W-1:0];
      REG_DESC_NSYM: staged.n_sym = data[BB_NSYM_W-1:0];
      REG_DESC_STREAMS: begin
        staged.n_streams = data[2:0];
        for (int j = 0; j < BB_STREAMS; j++) staged.mods[j] = data[4*j+4+:3];
      end
      REG_DESC_G: begin
        staged.g     = data[BB_G_W-1:0];
        staged.g_exp = data[16+:BB_G_EXP_W];
      end
      REG_DESC_DL_LO: staged.deadline[31:0] = data;
      REG_DESC_DL_HI: staged.deadline[63:32] = data;
      REG_DESC_NRX: begin
        staged.n_rx    = data[BB_NRX_W-1:0];
        staged.qr_mmse = data[8];
      end
      REG_DESC_PUSH: begin
        if (data[0]) begin
          result = bb_model_push(staged);
          push_results.push_back(result);
        end
      end
      REG_STATUS: begin
        // an event of the write's own edge keeps its bit
        if (data[BB_EVENTS-1:0] != 0) events_cleared = 1'b1;
        for (int n = 0; n < BB_EVENTS; n++)
        if (data[n]) begin
          status_base[n]   = edge_counts[n];
          status_sticky[n] = 1'b0;
        end
      end
      REG_IRQ_ENABLE: irq_enable = data;
      REG_TIME_LOAD_LO: time_staged[31:0] = data;
      REG_TIME_LOAD_HI: time_staged[63:32] = data;
      REG_TIME_CMD:
      if (data[0]) begin
        sb.time_load(cyc + 1, longint'(time_staged));
        bb_model_time_load(64'(cyc + 1), time_staged);
      end
      default: ;
    endcase
  endfunction

  function automatic void host_reset();
    staged        = '0;
    staged.n_rx   = BB_NRX_4;
    irq_enable    = '0;
    time_staged   = '0;
    events_cleared = 1'b0;
    for (int n = 0; n < BB_EVENTS; n++) begin
      status_base[n]   = 0;
      status_sticky[n] = 1'b0;
    end
  endfunction

  function automatic bit sources_idle();
    return u_chan_src.idle() && u_rx_src.idle() && u_prior_src.idle();
  endfunction

  // Monitor. At every edge the model's join runs first, then the edge's
  // transfers enter the model's slices, then the host's register write, so
  // each is seen from the next edge as in the block.

  always @(negedge clk) begin
    if (in_reset) begin
      if (!was_reset) begin
        bb_model_reset();
        sb.reset();
        host_reset();
        either_base  = sb.either_form;
        out_hold     = 1'b0;
        rx_in_symbol = 1'b0;
        chan_in_packet = 1'b0;
      end
      was_reset = 1'b1;
      if (chan_tready !== 1'b0 || rx_tready !== 1'b0 || prior_tready !== 1'b0 ||
          pready !== 1'b0 || llr_tvalid !== 1'b0 || irq !== 1'b0)
        fail($sformatf(
             "in reset: TREADY %b%b%b PREADY %b TVALID %b irq %b",
             chan_tready,
             rx_tready,
             prior_tready,
             pready,
             llr_tvalid,
             irq
             ));
    end else begin
      int joined;
      bit [32:0] joined_user;
      bit joined_last;
      longint unsigned input_cycle;
      longint unsigned transfer;
      was_reset = 1'b0;

      if ($isunknown({chan_tready, rx_tready, prior_tready, pready, llr_tvalid, irq}))
        fail($sformatf("unknown control output at cycle %0d", cyc));
      if (pready !== 1'b1) fail($sformatf("PREADY low out of reset at cycle %0d", cyc));

      // Slice room. The data and a-priori slices drain by the join rules, so
      // their TREADY is exact. The model's channel slice drains no later
      // than the block's, so only a full one is certain.
      if (rx_tready !== (bb_model_held(1) < 2))
        fail($sformatf("data TREADY %b with %0d vectors in the slice at cycle %0d", rx_tready,
                       bb_model_held(1), cyc));
      if (prior_tready !== (bb_model_held(2) < 2))
        fail($sformatf("a-priori TREADY %b with %0d beats in the slice at cycle %0d",
                       prior_tready, bb_model_held(2), cyc));
      if (chan_tready !== 1'b0 && bb_model_held(0) >= 2)
        fail($sformatf("channel TREADY high with a full slice at cycle %0d", cyc));

      if (cyc == 0)
        first_cycle_seen = {
          psel && penable, prior_tvalid && prior_tready, rx_tvalid && rx_tready,
          chan_tvalid && chan_tready
        };

      // join
      for (int n = 0; n < BB_EVENTS; n++) begin
        edge_counts[n] = bb_model_effective_events(n);
        if (n == BB_EV_NOT_READY && edge_counts[n] >= 0)
          edge_counts[n] += int'(sb.either_form - either_base);
      end
      joined = bb_model_edge(cyc, joined_user, joined_last, input_cycle, transfer);
      if (joined == 1) begin
        sb.vector_in(joined_user, joined_last, longint'(input_cycle), longint'(transfer));
        vector_join_cycle = cyc;
        vector_join_cycles.push_back(cyc);
      end
      else if (joined == 2) begin
        framing_drops++;
        framing_drop_cycle = cyc;
      end
      if (joined != 0) progress_cycle = cyc;

      // channel estimates
      if (chan_tvalid && chan_tready) begin
        bb_model_chan_beat(chan_tdata, chan_tuser, chan_tlast, cyc);
        chan_beats++;
        if (!chan_in_packet) chan_first_cycles.push_back(cyc);
        chan_in_packet = !chan_tlast;
        if (chan_tlast) chan_tlast_cycles.push_back(cyc);
        progress_cycle = cyc;
      end

      // received vectors
      if (rx_tvalid && rx_tready) begin
        bb_model_rx_beat(rx_tdata, rx_tuser, rx_tlast, cyc);
        if (!rx_in_symbol) first_vector_cycle.push_back(cyc);
        rx_in_symbol = !rx_tlast;
        if (rx_tlast) rx_tlast_cycles.push_back(cyc);
        progress_cycle = cyc;
      end

      // a-priori LLRs
      if (prior_tvalid && prior_tready) begin
        bb_model_prior_beat(prior_tdata, prior_tuser, cyc);
        prior_beats++;
        progress_cycle = cyc;
      end

      // host
      if (psel && penable && pready) begin
        if (pslverr !== !mapped(paddr))
          fail($sformatf("PSLVERR %b for an access to %h", pslverr, paddr));
        if (pwrite) host_write(paddr, pwdata);
        else if ($isunknown(prdata)) fail($sformatf("PRDATA unknown at %h", paddr));
        progress_cycle = cyc;
      end

      // LLR output
      if (llr_tvalid) begin
        if ($isunknown({llr_tdata, llr_tuser, llr_tlast}))
          fail($sformatf("unknown LLR beat at cycle %0d", cyc));
        if (!out_hold) out_first = cyc;
        else if (llr_tdata !== hold_data || llr_tuser !== hold_user || llr_tlast !== hold_last)
          fail($sformatf("LLR beat changed while stalled at cycle %0d", cyc));
        if (llr_tready) begin
          sb.beat_out(llr_tdata, llr_tuser, llr_tlast, out_first, cyc);
          progress_cycle = cyc;
        end
      end else if (out_hold) begin
        fail($sformatf("TVALID dropped before TREADY at cycle %0d", cyc));
      end
      out_hold  = llr_tvalid && !llr_tready;
      hold_data = llr_tdata;
      hold_user = llr_tuser;
      hold_last = llr_tlast;

      // watchdog
      // Idle waits count too, so a host access that never completes or a
      // block that never leaves reset ends the test here.
      if (!test_done && cyc - progress_cycle > watchdog_cycles)
        $fatal(
            1,
            "FAIL %s: no progress for %0d cycles at cycle %0d (chan %0b rx %0b prior %0b)",
            test_name,
            watchdog_cycles,
            cyc,
            chan_tvalid,
            rx_tvalid,
            prior_tvalid
        );
      if (cyc > max_cycles) $fatal(1, "FAIL %s: cycle limit %0d reached", test_name, max_cycles);
    end
  end

  // APB host. Read data is the register's value in the setup cycle, whose
  // number the host keeps for the tests.
  longint apb_setup_cycle;

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err,
                            input logic [3:0] strb = 4'hF, input logic [2:0] prot = 3'b000);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= write ? wdata : 32'h0;
    pstrb   <= strb;
    pprot   <= prot;
    @(negedge clk);
    apb_setup_cycle = in_reset ? -1 : cyc;
    @(posedge clk);
    penable <= 1'b1;
    do @(negedge clk); while (pready !== 1'b1);
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    logic err;
    apb_access(1'b1, addr, data, unused, err);
    if (err !== 1'b0) fail($sformatf("PSLVERR on write to %h", addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    apb_access(1'b0, addr, 32'h0, data, err);
    if (err !== 1'b0) fail($sformatf("PSLVERR on read of %h", addr));
  endtask

  task automatic apb_check(input logic [11:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    apb_read(addr, data);
    if (data !== expected) fail($sformatf("%s: read %h, expected %h", what, data, expected));
  endtask

  task automatic write_settings(input logic [31:0] value);
    apb_write(REG_SETTINGS, value);
  endtask

  function automatic logic [31:0] g_word(input bb_desc_t d);
    return 32'({d.g_exp, d.g});
  endfunction

  function automatic logic [31:0] nrx_word(input bb_desc_t d);
    return {23'h0, d.qr_mmse, 4'h0, d.n_rx};
  endfunction

  // stage and push a descriptor, returning the model's verdict
  task automatic push_desc(input bb_desc_t d, output bit accepted);
    int n;
    apb_write(REG_DESC_ID, 32'(d.pkt_id));
    apb_write(REG_DESC_NSC, 32'(d.n_sc));
    apb_write(REG_DESC_NSYM, 32'(d.n_sym));
    apb_write(REG_DESC_STREAMS, {
              13'h0, d.mods[3], 1'b0, d.mods[2], 1'b0, d.mods[1], 1'b0, d.mods[0], 1'b0, d.n_streams
              });
    apb_write(REG_DESC_G, g_word(d));
    apb_write(REG_DESC_DL_LO, d.deadline[31:0]);
    apb_write(REG_DESC_DL_HI, d.deadline[63:32]);
    // DESC_NRX holds its value across pushes, so it is written only to change it
    if (staged.n_rx != d.n_rx || staged.qr_mmse != d.qr_mmse) apb_write(REG_DESC_NRX, nrx_word(d));
    n = push_results.size();
    apb_write(REG_DESC_PUSH, 32'h1);
    if (push_results.size() <= n) begin
      fail("descriptor push not seen by the monitor");
      accepted = 1'b0;
    end else begin
      accepted = (push_results[n] != 0);
    end
  endtask

  task automatic push_packet(input bb_packet p);
    bit accepted;
    push_desc(p.desc, accepted);
    if (!accepted) fail($sformatf("model refused the descriptor of packet %0d", p.id()));
  endtask

  task automatic do_reset(input int unsigned cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_until_cycle(input longint c);
    do @(negedge clk); while (in_reset || cyc < c);
  endtask

  // stimulus helpers
  int unsigned next_id;

  function automatic bb_packet new_packet(
      input int unsigned n_sc, input int unsigned n_sym, input int unsigned n_s,
      input int unsigned mods[BB_STREAMS], input real snr_db = -1.0, input int unsigned n_rx = 4);
    bb_packet p;
    p       = new(next_id, n_sc, n_sym, n_s, mods, rng.next(), snr_db, n_rx);
    next_id = (next_id + 1) % 256;
    return p;
  endfunction

  task automatic queue_chan(input bb_packet p, input bb_pace pace, input int tlast_beat = -1,
                            input int extra_beats = 0);
    bb_beat q[$];
    p.chan_beats(q, rng, pace, tlast_beat, extra_beats);
    foreach (q[k]) u_chan_src.push(q[k]);
  endtask

  task automatic queue_symbols(input bb_packet p, input int unsigned first_sym,
                               input int unsigned count, input bb_pace pace,
                               input longint at_cycle = -1, input bit apriori = 1'b0,
                               input int data_sym = -1, input int n_vec = -1);
    bb_beat q[$];
    for (int unsigned s = 0; s < count; s++) begin
      int unsigned source_sym;
      source_sym = (data_sym < 0) ? first_sym + s : unsigned'(data_sym) + s;
      p.symbol_beats(q, rng, pace, first_sym + s, source_sym, apriori, n_vec);
    end
    if (q.size() > 0) q[0].at_cycle = at_cycle;
    foreach (q[k]) u_rx_src.push(q[k]);
  endtask

  task automatic queue_prior(input bb_packet p, input int unsigned sym, input int unsigned data_sym,
                             input bb_pace pace, input int skip_sc = -1,
                             input int stale_after = -1);
    for (int unsigned sc = 0; sc < p.n_sc; sc++) begin
      bb_beat b;
      if (int'(sc) != skip_sc) begin
        b     = p.prior_beat(rng, sym, data_sym, sc);
        b.gap = pace.next_gap(rng);
        u_prior_src.push(b);
      end
      if (int'(sc) == stale_after) begin
        // an old beat of this symbol, to be dropped
        b     = p.prior_beat(rng, sym, data_sym, 0);
        b.gap = 0;
        u_prior_src.push(b);
      end
    end
  endtask

  // the cycle by which the channel of a packet is READY
  function automatic longint qr_ready_cycle(input bb_packet p, input longint last_beat);
    return last_beat + 2 * longint'(p.n_sc) + 200;
  endfunction

  task automatic wait_chan_last(input int k, output longint cycle);
    do @(negedge clk); while (chan_tlast_cycles.size() <= k);
    cycle = chan_tlast_cycles[k];
  endtask

  // channel first, data exactly when the QR must be done
  task automatic run_packet(input bb_packet p, input bb_pace chan_pace, input bb_pace rx_pace,
                            output longint data_start);
    int k;
    longint last_beat;
    push_packet(p);
    k = chan_tlast_cycles.size();
    queue_chan(p, chan_pace);
    wait_chan_last(k, last_beat);
    data_start = qr_ready_cycle(p, last_beat);
    queue_symbols(p, 0, p.n_sym, rx_pace, data_start);
  endtask

  // wait for the inputs to finish and the output to drain
  task automatic drain(input int unsigned limit = 20000);
    int unsigned waited;
    do @(negedge clk); while (!sources_idle());
    waited = 0;
    while ((sb.accepted.size() != 0 || bb_model_held(1) != 0 || !stalls_over()) &&
           waited < limit) begin
      @(negedge clk);
      waited++;
    end
    wait_cycles(LATENCY + 20);
  endtask

  string event_names[BB_EVENTS] = '{
      "NOT_READY",
      "FRAMING_DROP",
      "CHANNEL_DROP",
      "DEADLINE_MISS",
      "INDEX_ERROR",
      "CHANNEL_LENGTH",
      "APRIORI_ERROR",
      "OVERRUN",
      "QUEUE_OVERFLOW",
      "DESC_INVALID",
      "PACKET_SKIPPED"
  };

  // counters, STATUS and irq against the model
  logic [31:0] counts_read[BB_EVENTS];

  task automatic check_events(input logic [31:0] require_model = '0);
    logic [31:0] status;
    logic [31:0] expected_status;
    logic [31:0] known;
    logic [31:0] last_event;
    int model;
    expected_status = '0;
    known           = '0;
    for (int n = 0; n < BB_EVENTS; n++) begin
      apb_read(REG_COUNT0 + 12'(4 * n), counts_read[n]);
      model = model_events(n);
      if (model < 0) begin
        $display("event %s count %0d (model: unknown)", event_names[n], counts_read[n]);
        if (require_model[n]) fail($sformatf("model gives no count for %s", event_names[n]));
      end else begin
        $display("event %s count %0d (model %0d)", event_names[n], counts_read[n], model);
        if (longint'(counts_read[n]) != longint'(model))
          fail($sformatf("%s count %0d, model %0d", event_names[n], counts_read[n], model));
        known[n]           = 1'b1;
        expected_status[n] = status_sticky[n] || (longint'(model) > status_base[n]);
      end
    end
    apb_read(REG_STATUS, status);
    if (((status ^ expected_status) & known) != 0 || status[31:BB_EVENTS] != 0)
      fail($sformatf("STATUS %h, expected %h on the known bits %h", status, expected_status, known
           ));
    apb_read(REG_LAST_EVENT, last_event);
    if (last_event[31:16] != 0 || last_event[7:4] != 0 || last_event[3:0] >= BB_EVENTS)
      fail($sformatf("LAST_EVENT %h has bad fields", last_event));
    else if (!events_cleared && status != 0 && known[last_event[3:0]] &&
             counts_read[last_event[3:0]] == 0 &&
             !status[last_event[3:0]])
      fail($sformatf("LAST_EVENT names %s, which never happened", event_names[last_event[3:0]]));
    wait_cycles(2);
    if (irq !== |(status & irq_enable))
      fail($sformatf("irq %b with STATUS %h and IRQ_ENABLE %h", irq, status, irq_enable));
  endtask

  task automatic expect_count(input int code, input longint expected);
    logic [31:0] value;
    apb_read(REG_COUNT0 + 12'(4 * code), value);
    if (longint'(value) != expected)
      fail($sformatf("%s counter %0d, expected %0d", event_names[code], value, expected));
  endtask

  task automatic expect_no_not_ready(input string what);
    if (sb.not_ready_out != 0)
      fail($sformatf("%s: %0d vectors came out not ready", what, sb.not_ready_out));
  endtask

  task automatic finish_test();
    drain();
    rows_finish();
    test_done = 1'b1;
    sb.final_check();
    if (bb_model_held(1) != 0)
      fail($sformatf("%0d accepted vectors still wait at the join", bb_model_held(1)));
    if (bb_model_anomalies() != 0)
      fail($sformatf("the block accepted %0d transfers it should have refused", bb_model_anomalies()
           ));
    if (bb_model_ready_unknown() != 0)
      $display(
          "figures: %0d vectors with readiness open by the QR timing", bb_model_ready_unknown()
      );
    check_events();
    sb.report();
    if (framing_drops > 0) $display("figures: %0d vectors dropped for framing", framing_drops);
    if (errors == 0) begin
      $display("PASS %s seed %0d (%0d cycles)", test_name, seed, cyc);
      $finish;
    end else begin
      $display("FAIL %s seed %0d: %0d errors", test_name, seed, errors);
      $fatal(1, "FAIL %s", test_name);
    end
  endtask

  `include "bb_tb_rows.svh"
  `include "bb_tb_tests.svh"
  `include "bb_tb_cov.svh"
  `include "bb_tb_random.svh"
  `include "bb_tb_queue_random.svh"

  initial begin
    longint unsigned value;
    rst_n         = 1'b0;
    paddr         = '0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    llr_tready    = 1'b0;
    chan_beats    = 0;
    framing_drops = 0;
    framing_drop_cycle = -1;
    vector_join_cycle = -1;
    prior_beats   = 0;
    out_hold      = 1'b0;
    was_reset     = 1'b0;
    rx_in_symbol  = 1'b0;
    chan_in_packet = 1'b0;
    test_done     = 1'b0;
    next_id       = 1;
    host_reset();

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "qpsk_4x2";
    if (!$value$plusargs("SEED=%d", seed)) seed = 64'($urandom());
    if (!$value$plusargs("WATCHDOG=%d", value)) value = 40000;
    watchdog_cycles = longint'(value);
    if (!$value$plusargs("MAX_CYCLES=%d", value)) value = 3000000;
    max_cycles         = longint'(value);
    rng                = new(seed);
    sink_rng           = new(seed ^ 64'h0123_4567_89AB_CDEF);
    sb                 = new(LATENCY, bb_ts_delay(CFG));
    sink_ready_percent = 100;
    bb_model_config(int'(CFG.k), int'(CFG.window), int'(CFG.subcarriers), int'(CFG.desc_depth));
    // L comes from the design's package, so hold it to the model's figure
    if (int'(LATENCY) != bb_model_latency() || int'(bb_ts_delay(CFG)) != bb_model_latency() - 2)
      fail($sformatf("L %0d and stamp delay %0d, the model gives %0d and %0d", LATENCY,
                     bb_ts_delay(CFG), bb_model_latency(), bb_model_latency() - 2));
    $display("test %s seed %0d", test_name, seed);

    do_reset(4);
    progress_cycle = 0;
    run_test(test_name);
    finish_test();
  end

endmodule
