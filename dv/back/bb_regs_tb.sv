// Register block and time base testbench, checked against a register model
module bb_regs_tb;
  import bb_pkg::*;

  localparam int unsigned EVENTS = 11;
  localparam bit [31:0] ID_VALUE = 32'h424D_0301;

  typedef struct {
    bit [11:0] addr;
    bit        write;
    bit [31:0] data;
    bit [10:0] events_on_access;  // event codes raised in the access cycle
  } op_t;

  logic                                             clk;
  logic                                             rst_n;
  logic         [               11:0]               paddr;
  logic                                             psel;
  logic                                             penable;
  logic                                             pwrite;
  logic         [               31:0]               pwdata;
  logic         [               31:0]               prdata;
  logic                                             pready;
  logic                                             pslverr;
  logic                                             irq;
  logic                                             enable;
  bb_settings_t                                     settings;
  logic         [BB_PRIOR_WAIT_W-1:0]               prior_wait;
  logic                                             desc_push;
  bb_desc_t                                         desc;
  logic                                             time_load;
  logic         [      BB_TIME_W-1:0]               time_load_value;
  logic         [      BB_TIME_W-1:0]               time_base;
  logic         [                2:0]               queue_count;
  bb_events_t                                       events;
  logic         [      BB_EVENTS-1:0][BB_PKT_W-1:0] event_pkt;

  bb_regs #(
      .CFG(BB_CFG_PRODUCT)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (4'hF),
      .pprot          (3'd0),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .enable         (enable),
      .settings       (settings),
      .prior_wait     (prior_wait),
      .desc_push      (desc_push),
      .desc           (desc),
      .time_load      (time_load),
      .time_load_value(time_load_value),
      .time_base      (time_base),
      .queue_count    (queue_count),
      .events         (events),
      .event_pkt      (event_pkt)
  );

  bb_timebase u_timebase (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (time_load),
      .load_value(time_load_value),
      .time_base (time_base)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  // model
  bit  [31:0] m_ctrl;
  bit  [31:0] m_settings;
  bit  [31:0] m_prior_wait;
  bit  [31:0] m_time_hi;
  bit  [31:0] m_stage                                                  [12'h018 : 12'h01C];
  bit  [31:0] m_desc                                                   [12'h040 : 12'h05C];
  bit  [10:0] m_status;
  bit  [10:0] m_irq_enable;
  bit  [31:0] m_last_event;
  bit  [31:0] m_count                                                  [           EVENTS];
  bit         m_irq;
  bit  [63:0] m_time;
  bit         m_load_next;
  bit         m_push;
  int         cycle;

  // APB driver
  op_t        ops                                                      [                $];
  op_t        current;
  int         phase;  // 0 idle, 1 setup, 2 access
  bit  [31:0] last_read;
  bit         last_error;
  bit  [31:0] setup_read;  // read data and error as of the setup cycle
  bit         setup_error;

  // event stimulus of the next cycle
  bit  [10:0] event_codes;
  bit         framing_both;
  int         event_rate;

  function automatic bit mapped(input bit [11:0] addr);
    bit [11:0] a = {addr[11:2], 2'b00};
    case (a)
      12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h018, 12'h01C, 12'h020, 12'h040,
      12'h044, 12'h048, 12'h04C, 12'h050, 12'h054, 12'h058, 12'h05C, 12'h060, 12'h064, 12'h080,
      12'h084, 12'h090:
      return 1'b1;
      default: return a >= 12'h0A0 && a <= 12'h0C8;
    endcase
  endfunction

  function automatic bit [31:0] model_read(input bit [11:0] addr);
    bit [11:0] a = {addr[11:2], 2'b00};
    if (a >= 12'h0A0 && a <= 12'h0C8) return m_count[(a-12'h0A0)/4];
    case (a)
      12'h000: return ID_VALUE;
      12'h004: return m_ctrl;
      12'h008: return m_settings;
      12'h00C: return m_prior_wait;
      12'h010: return m_time[31:0];
      12'h014: return m_time_hi;
      12'h018, 12'h01C: return m_stage[a];
      12'h040, 12'h044, 12'h048, 12'h04C, 12'h050, 12'h054, 12'h058, 12'h05C: return m_desc[a];
      12'h064: return 32'(queue_count);
      12'h080: return 32'(m_status);
      12'h084: return 32'(m_irq_enable);
      12'h090: return m_last_event;
      default: return '0;
    endcase
  endfunction

  function automatic bit [31:0] write_mask(input bit [11:0] a);
    case (a)
      12'h004: return 32'h0000_0001;
      12'h008: return 32'h0007_7FF3;
      12'h00C: return 32'h0000_FFFF;
      12'h040: return 32'h0000_00FF;
      12'h044: return 32'h0000_1FFF;
      12'h048: return 32'h0000_FFFF;
      12'h04C: return 32'h0007_7777;
      12'h050: return 32'h0007_FFFF;
      12'h05C: return 32'h0000_010F;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  task automatic model_reset();
    m_ctrl = 32'h1;
    m_settings = 32'h0002_7F20;
    m_prior_wait = 32'h0000_0100;
    m_time_hi = '0;
    foreach (m_stage[a]) m_stage[a] = '0;
    foreach (m_desc[a]) m_desc[a] = '0;
    m_desc[12'h05C] = 32'h4;
    m_status = '0;
    m_irq_enable = '0;
    m_last_event = '0;
    foreach (m_count[n]) m_count[n] = '0;
    m_irq = 0;
    m_time = '0;
    m_load_next = 0;
    m_push = 0;
  endtask

  // outputs that mirror registers
  task automatic check_outputs();
    bb_desc_t d;
    if (pready !== 1'b1) fail($sformatf("cycle %0d: PREADY low out of reset", cycle));
    if (irq !== m_irq) fail($sformatf("cycle %0d: irq %b, expected %b", cycle, irq, m_irq));
    if (time_base !== m_time)
      fail($sformatf("cycle %0d: time base %h, expected %h", cycle, time_base, m_time));
    if (enable !== m_ctrl[0]) fail($sformatf("cycle %0d: enable %b", cycle, enable));
    if (settings.norm_linf !== m_settings[0] || settings.llr_extrinsic !== m_settings[1]
        || settings.llr_shift !== m_settings[7:4] || settings.clip !== m_settings[14:8]
        || settings.apriori_scale !== m_settings[18:16])
      fail($sformatf("cycle %0d: settings %p", cycle, settings));
    if (32'(prior_wait) !== m_prior_wait)
      fail($sformatf("cycle %0d: prior_wait %h, expected %h", cycle, prior_wait, m_prior_wait));
    if (desc_push !== m_push) fail($sformatf("cycle %0d: desc_push %b", cycle, desc_push));
    if (desc_push) begin
      d = desc;
      if (d.pkt_id !== m_desc[12'h040][7:0] || d.n_sc !== m_desc[12'h044][12:0]
          || d.n_sym !== m_desc[12'h048][15:0] || d.n_streams !== m_desc[12'h04C][2:0]
          || d.mods[0] !== m_desc[12'h04C][6:4] || d.mods[1] !== m_desc[12'h04C][10:8]
          || d.mods[2] !== m_desc[12'h04C][14:12] || d.mods[3] !== m_desc[12'h04C][18:16]
          || d.g !== m_desc[12'h050][15:0] || d.g_exp !== m_desc[12'h050][18:16]
          || d.deadline !== {m_desc[12'h058], m_desc[12'h054]}
          || d.n_rx !== m_desc[12'h05C][3:0] || d.qr_mmse !== m_desc[12'h05C][8])
        fail($sformatf("cycle %0d: pushed descriptor %p", cycle, d));
    end
  endtask

  // No APB output may follow an APB input of the same cycle: flip the inputs
  // between the edges, look again, and put them back before the next edge.
  task automatic check_registered_outputs();
    logic [31:0] data_seen;
    logic        error_seen;
    logic        ready_seen;
    logic [11:0] saved_addr;
    logic        saved_sel;
    logic        saved_enable;
    logic        saved_write;
    logic [31:0] saved_wdata;
    data_seen = prdata;
    error_seen = pslverr;
    ready_seen = pready;
    saved_addr = paddr;
    saved_sel = psel;
    saved_enable = penable;
    saved_write = pwrite;
    saved_wdata = pwdata;
    paddr = ~saved_addr;
    psel = !saved_sel;
    penable = !saved_enable;
    pwrite = !saved_write;
    pwdata = ~saved_wdata;
    #1;
    if (prdata !== data_seen || pslverr !== error_seen || pready !== ready_seen)
      fail($sformatf("cycle %0d: APB outputs follow same-cycle inputs", cycle));
    paddr = saved_addr;
    psel = saved_sel;
    penable = saved_enable;
    pwrite = saved_write;
    pwdata = saved_wdata;
    #1;
  endtask

  // one cycle: drive at the falling edge, check, advance the model
  task automatic step();
    bit [10:0] hit;
    bit [ 1:0] increment [EVENTS];
    bit        access;
    bit [11:0] a;
    bit        clear;
    bit [10:0] w1c;
    bit [63:0] time_next;

    // APB phase
    if (phase == 0 && ops.size() > 0) begin
      current = ops.pop_front();
      phase   = 1;
    end else if (phase == 1) begin
      phase = 2;
    end else if (phase == 2) begin
      phase = (ops.size() > 0) ? 1 : 0;
      if (phase == 1) current = ops.pop_front();
    end
    psel = phase != 0;
    penable = phase == 2;
    paddr = (phase != 0) ? current.addr : 12'($urandom);
    pwrite = (phase != 0) ? current.write : 1'($urandom);
    pwdata = (phase != 0) ? current.data : $urandom;
    access = phase == 2;
    a = {current.addr[11:2], 2'b00};

    // events
    hit = '0;
    if ($urandom_range(0, 99) < event_rate) hit = 11'($urandom) & 11'($urandom);
    if (access) hit |= current.events_on_access;
    hit |= event_codes;
    event_codes = '0;
    events = '0;
    events.not_ready = hit[0];
    events.framing_drop_vec = hit[1];
    events.framing_drop_chan = hit[1] && (framing_both || $urandom_range(0, 1));
    framing_both = 0;
    events.channel_drop = hit[2];
    events.deadline_miss = hit[3];
    events.index_error = hit[4];
    events.channel_length = hit[5];
    events.apriori_error = hit[6];
    events.overrun = hit[7];
    events.queue_overflow = hit[8];
    events.desc_invalid = hit[9];
    events.packet_skipped = hit[10];
    foreach (event_pkt[n]) event_pkt[n] = 8'($urandom);
    foreach (increment[n]) increment[n] = {1'b0, hit[n]};
    increment[1] = 2'(events.framing_drop_vec) + 2'(events.framing_drop_chan);
    if ($urandom_range(0, 9) == 0) queue_count = 3'($urandom_range(0, 4));

    // the push leaves in the access cycle
    m_push = access && current.write && a == 12'h060 && current.data[0];
    #1;
    check_outputs();
    if (access) begin
      if (pslverr !== setup_error)
        fail($sformatf("cycle %0d: PSLVERR %b at %h", cycle, pslverr, current.addr));
      if (!current.write) begin
        last_read  = prdata;
        last_error = pslverr;
        if (prdata !== setup_read)
          fail($sformatf(
               "cycle %0d: read %h gave %h, expected %h", cycle, current.addr, prdata, setup_read));
      end else if (prdata !== '0) begin
        fail($sformatf("cycle %0d: PRDATA %h in a write", cycle, prdata));
      end
    end else begin
      if (pslverr !== 1'b0) fail($sformatf("cycle %0d: PSLVERR outside an access", cycle));
      if (prdata !== '0) fail($sformatf("cycle %0d: PRDATA %h outside an access", cycle, prdata));
    end
    check_registered_outputs();

    // the read data is taken from the model as of the setup cycle
    if (phase == 1) begin
      setup_read  = current.write ? '0 : model_read(current.addr);
      setup_error = !mapped(current.addr);
    end

    // model: next state
    clear = access && current.write && a == 12'h004 && current.data[1];
    w1c = (access && current.write && a == 12'h080) ? current.data[10:0] : '0;
    m_irq = |(m_status & m_irq_enable);
    m_status = (m_status & ~w1c) | hit;
    for (int n = 0; n < EVENTS; n++) begin
      longint unsigned value = clear ? 0 : m_count[n];
      value += increment[n];
      m_count[n] = (value > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(value);
    end
    for (int n = EVENTS - 1; n >= 0; n--) begin
      if (hit[n]) m_last_event = {16'b0, event_pkt[n], 4'b0, 4'(n)};
    end
    time_next = m_time + 1;
    if (m_load_next) time_next = {m_stage[12'h01C], m_stage[12'h018]} + 1;
    m_load_next = 0;
    if (phase == 1 && !current.write && a == 12'h010) m_time_hi = m_time[63:32];
    if (access && current.write && mapped(current.addr)) begin
      case (a)
        12'h004: m_ctrl = current.data & write_mask(a);
        12'h008: m_settings = current.data & write_mask(a);
        12'h00C: m_prior_wait = current.data & write_mask(a);
        12'h018, 12'h01C: m_stage[a] = current.data;
        12'h020: m_load_next = current.data[0];
        12'h040, 12'h044, 12'h048, 12'h04C, 12'h050, 12'h054, 12'h058, 12'h05C:
        m_desc[a] = current.data & write_mask(a);
        12'h084: m_irq_enable = current.data[10:0];
        default: ;
      endcase
    end

    @(posedge clk);
    // the load shows in the cycle after the access
    m_time = time_next;
    if (m_load_next) m_time = {m_stage[12'h01C], m_stage[12'h018]};
    @(negedge clk);
    cycle++;
  endtask

  task automatic wait_idle();
    while (ops.size() > 0 || phase != 0) step();
    step();
  endtask

  task automatic write_reg(input bit [11:0] addr, input bit [31:0] data,
                           input bit [10:0] with_events = '0);
    ops.push_back('{addr: addr, write: 1'b1, data: data, events_on_access: with_events});
  endtask

  task automatic read_reg(input bit [11:0] addr, input bit [10:0] with_events = '0);
    ops.push_back('{addr: addr, write: 1'b0, data: $urandom, events_on_access: with_events});
  endtask

  task automatic read_all();
    for (int a = 0; a < 12'h0D0; a += 4) read_reg(12'(a));
  endtask

  initial begin
    rst_n = 1'b0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    events = '0;
    event_pkt = '0;
    queue_count = 3'd2;
    event_codes = '0;
    framing_both = 0;
    event_rate = 0;
    phase = 0;
    model_reset();
    repeat (3) @(negedge clk);
    if (pready !== 1'b0 || irq !== 1'b0 || desc_push !== 1'b0 || time_load !== 1'b0)
      fail("outputs active in reset");
    rst_n = 1'b1;
    cycle = 0;

    // reset values, then every register written and read back
    read_all();
    wait_idle();
    for (int a = 0; a < 12'h0D0; a += 4) write_reg(12'(a), $urandom);
    write_reg(12'h080, 32'h7FF);
    read_all();
    wait_idle();
    for (int a = 0; a < 12'h0D0; a += 4) write_reg(12'(a) | 12'($urandom_range(0, 3)), $urandom);
    read_all();
    wait_idle();

    // unmapped addresses, reads give zero and writes change nothing
    for (int i = 0; i < 40; i++) begin
      automatic bit [11:0] a;
      do a = 12'($urandom); while (mapped(a));
      write_reg(a, $urandom);
      read_reg(a);
    end
    read_all();
    wait_idle();

    // time load against the increment, and the TIME_HI capture
    write_reg(12'h018, 32'hFFFF_FFF0);
    write_reg(12'h01C, 32'h0000_0001);
    write_reg(12'h020, 32'h1);
    wait_idle();
    repeat (20) step();
    read_reg(12'h010);
    read_reg(12'h014);
    write_reg(12'h020, 32'h0);
    write_reg(12'h020, 32'h1);
    read_reg(12'h010);
    read_reg(12'h014);
    wait_idle();

    // W1C and counter clear against an event in the same cycle
    event_rate = 0;
    for (int code = 0; code < EVENTS; code++) begin
      event_codes[code] = 1'b1;
      step();
      write_reg(12'h080, 32'(1 << code), 11'(1 << code));
      read_reg(12'h080);
      write_reg(12'h080, 32'(1 << code));
      read_reg(12'h080);
      write_reg(12'h004, 32'h3, 11'(1 << code));
      read_reg(12'h0A0 + 12'(4 * code));
      write_reg(12'h004, 32'h3);
      read_reg(12'h0A0 + 12'(4 * code));
      wait_idle();
    end
    framing_both = 1;
    write_reg(12'h004, 32'h3, 11'h002);
    read_reg(12'h0A4);
    wait_idle();

    // saturation, from counters preset just below the limit
    wait_idle();
    for (int n = 0; n < EVENTS; n++) m_count[n] = 32'hFFFF_FFFD + 32'(n % 3);
    force u_regs.count_q = {
      m_count[10],
      m_count[9],
      m_count[8],
      m_count[7],
      m_count[6],
      m_count[5],
      m_count[4],
      m_count[3],
      m_count[2],
      m_count[1],
      m_count[0]
    };
    events = '0;
    @(posedge clk);
    release u_regs.count_q;
    m_time++;
    m_irq = |(m_status & m_irq_enable);
    @(negedge clk);
    cycle++;
    framing_both = 1;
    event_codes  = 11'h7FF;
    repeat (3) begin
      step();
      framing_both = 1;
      event_codes  = 11'h7FF;
    end
    event_codes  = '0;
    framing_both = 0;
    for (int n = 0; n < EVENTS; n++) read_reg(12'h0A0 + 12'(4 * n));
    wait_idle();

    // LAST_EVENT takes the lowest code
    event_codes = 11'b101_1010_0000;
    step();
    read_reg(12'h090);
    wait_idle();

    // interrupt
    write_reg(12'h084, 32'h080);
    write_reg(12'h080, 32'h7FF);
    wait_idle();
    event_codes = 11'h080;
    repeat (5) step();
    write_reg(12'h080, 32'h080);
    wait_idle();
    repeat (3) step();

    // descriptor push, first with the antenna count at its reset value
    write_reg(12'h060, 32'h1);
    write_reg(12'h040, 32'h5A);
    write_reg(12'h044, 32'd1234);
    write_reg(12'h048, 32'd7);
    write_reg(12'h04C, 32'h0004_3214);
    write_reg(12'h050, 32'h0005_0180);
    write_reg(12'h054, 32'hDEAD_BEEF);
    write_reg(12'h058, 32'h0000_0042);
    write_reg(12'h060, 32'h1);
    write_reg(12'h060, 32'h0);
    write_reg(12'h060, 32'h1);
    wait_idle();

    // 4096-QAM on the last stream, the largest exponent
    write_reg(12'h04C, 32'h0005_4324);
    write_reg(12'h050, 32'h0007_FFFF);
    write_reg(12'h060, 32'h1);
    wait_idle();

    // antenna counts: 8, then codes the queue refuses, which the register keeps
    write_reg(12'h05C, 32'h0000_0008);
    read_reg(12'h05C);
    write_reg(12'h060, 32'h1);
    write_reg(12'h05C, 32'hFFFF_FFF5);
    read_reg(12'h05C);
    write_reg(12'h060, 32'h1);
    write_reg(12'h05C, 32'h0000_0000);
    write_reg(12'h060, 32'h1);
    write_reg(12'h05C, 32'h0000_0004);
    read_reg(12'h05C);
    wait_idle();

    // QR mode beside either antenna count, other bits dropped
    write_reg(12'h05C, 32'h0000_0104);
    read_reg(12'h05C);
    write_reg(12'h060, 32'h1);
    write_reg(12'h05C, 32'hFFFF_FEF8);
    read_reg(12'h05C);
    write_reg(12'h060, 32'h1);
    write_reg(12'h05C, 32'h0000_0108);
    write_reg(12'h060, 32'h1);
    write_reg(12'h040, 32'hC3);
    write_reg(12'h060, 32'h1);
    read_reg(12'h05C);
    write_reg(12'h05C, 32'h0000_00F4);
    read_reg(12'h05C);
    write_reg(12'h060, 32'h1);
    wait_idle();

    // random traffic with an event storm
    event_rate = 30;
    for (int i = 0; i < 1500; i++) begin
      automatic bit [11:0] a = 12'($urandom_range(0, 12'h0D0));
      case ($urandom_range(
          0, 5
      ))
        0: write_reg(12'h080, $urandom, 11'($urandom));
        1: write_reg(12'h004, $urandom, 11'($urandom));
        2: write_reg(a, $urandom);
        default: read_reg(a, 11'($urandom));
      endcase
      if ($urandom_range(0, 3) == 0) wait_idle();
    end
    wait_idle();

    // reset in the middle of traffic, with the QR mode set before it
    write_reg(12'h05C, 32'h0000_0108);
    wait_idle();
    write_reg(12'h018, $urandom);
    read_reg(12'h0BC);
    step();
    rst_n = 1'b0;
    #1;
    if (pready !== 1'b0 || irq !== 1'b0) fail("PREADY or irq high in reset");
    ops.delete();
    phase = 0;
    psel = 0;
    penable = 0;
    model_reset();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    read_all();
    wait_idle();

    // a transfer whose setup phase is the last cycle of reset completes in
    // the first cycle after reset with the reset values
    for (int unmapped = 0; unmapped < 2; unmapped++) begin
      @(negedge clk);
      rst_n = 1'b0;
      psel = 1'b0;
      penable = 1'b0;
      repeat (2) @(negedge clk);
      psel   = 1'b1;
      pwrite = 1'b0;
      paddr  = unmapped ? 12'h0FC : 12'h000;
      @(negedge clk);
      rst_n   = 1'b1;
      penable = 1'b1;
      #1;
      if (pready !== 1'b1) fail("PREADY low in the first cycle after reset");
      if (prdata !== (unmapped ? 32'h0 : ID_VALUE) || pslverr !== 1'(unmapped))
        fail($sformatf("read of %h across the reset gave %h, PSLVERR %b", paddr, prdata, pslverr));
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end

    if (errors == 0) $display("bb_regs_tb: PASS after %0d cycles", cycle);
    else $error("bb_regs_tb: %0d errors", errors);
    $finish;
  end

endmodule
