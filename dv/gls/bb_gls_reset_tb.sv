// Reset of the block from an unknown start state, for netlists

`ifndef BB_NETLIST
`define BB_NETLIST bb_mimo_top_reduced
`endif

module bb_gls_reset_tb;
  import bb_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned IDLE_CYCLES = 64;
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_UNMAPPED = 12'hFFC;
  localparam logic [31:0] ID_VALUE = 32'h424D_0301;

  logic clk = 1'b0;
  logic rst_n;

  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  logic chan_tvalid;
  logic chan_tready;
  logic [4*2*BB_SAMPLE_W-1:0] chan_tdata;
  logic [$bits(bb_chan_user_t)-1:0] chan_tuser;
  logic chan_tlast;
  logic rx_tvalid;
  logic rx_tready;
  logic [4*2*BB_SAMPLE_W-1:0] rx_tdata;
  logic [$bits(bb_rx_user_t)-1:0] rx_tuser;
  logic rx_tlast;
  logic prior_tvalid;
  logic prior_tready;
  logic [BB_LLR_BITS-1:0] prior_tdata;
  logic [$bits(bb_prior_user_t)-1:0] prior_tuser;
  logic prior_tlast;
  logic llr_tvalid;
  logic llr_tready;
  logic [BB_LLR_BITS-1:0] llr_tdata;
  logic [$bits(bb_llr_user_t)-1:0] llr_tuser;
  logic llr_tlast;

  `BB_NETLIST u_dut (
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

  wire [5:0] reset_low = {chan_tready, rx_tready, prior_tready, pready, irq, llr_tvalid};

  // our copy of the reset synchronizer
  logic [1:0] sync = 2'b00;
  wire in_reset = !sync[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync <= 2'b00;
    else sync <= {sync[0], 1'b1};
  end

  int errors = 0;
  int cycle = 0;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR: %s", msg);
  endfunction

  // unknown outputs after reset, counted per output
  localparam int OUTPUTS = 11;
  localparam string OUTPUT_NAMES[OUTPUTS] = '{
      "s_axis_chan_tready",
      "s_axis_rx_tready",
      "s_axis_prior_tready",
      "pready",
      "pslverr",
      "irq",
      "m_axis_llr_tvalid",
      "m_axis_llr_tlast",
      "prdata",
      "m_axis_llr_tdata",
      "m_axis_llr_tuser"
  };
  int unknown_cycles[OUTPUTS];
  int first_unknown[OUTPUTS];

  function automatic void known(input int index, input logic [BB_LLR_BITS-1:0] value);
    if (!$isunknown(value)) return;
    if (unknown_cycles[index] == 0) first_unknown[index] = cycle;
    unknown_cycles[index]++;
  endfunction

  // In reset the ready and valid outputs are low. After it every control
  // output is known, and the LLR payload whenever TVALID is high.
  always @(negedge clk) begin
    if (in_reset) begin
      if (reset_low !== '0)
        fail($sformatf("cycle %0d in reset: TREADY %b%b%b PREADY %b irq %b TVALID %b", cycle,
                       chan_tready, rx_tready, prior_tready, pready, irq, llr_tvalid));
    end else begin
      known(0, chan_tready);
      known(1, rx_tready);
      known(2, prior_tready);
      known(3, pready);
      known(4, pslverr);
      known(5, irq);
      known(6, llr_tvalid);
      known(7, llr_tlast);
      known(8, prdata);
      // TDATA and TUSER carry meaning only with TVALID high
      if (llr_tvalid !== 1'b0) begin
        known(9, llr_tdata);
        known(10, llr_tuser);
      end
    end
    cycle++;
  end

  task automatic idle_inputs();
    paddr        = '0;
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    pwdata       = '0;
    pstrb        = '0;
    pprot        = '0;
    chan_tvalid  = 1'b0;
    chan_tdata   = '0;
    chan_tuser   = '0;
    chan_tlast   = 1'b0;
    rx_tvalid    = 1'b0;
    rx_tdata     = '0;
    rx_tuser     = '0;
    rx_tlast     = 1'b0;
    prior_tvalid = 1'b0;
    prior_tdata  = '0;
    prior_tuser  = '0;
    prior_tlast  = 1'b0;
    llr_tready   = 1'b1;
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] value, output logic err);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= addr;
    @(posedge clk);
    penable <= 1'b1;
    do @(negedge clk); while (pready !== 1'b1);
    value = prdata;
    err   = pslverr;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  initial begin
    logic [31:0] value;
    logic err;

    // The sources are not reset with the block, so every input but the
    // reset is unknown until the reset is released.
    rst_n        = 1'b0;
    paddr        = 'x;
    psel         = 1'bx;
    penable      = 1'bx;
    pwrite       = 1'bx;
    pwdata       = 'x;
    pstrb        = 'x;
    pprot        = 'x;
    chan_tvalid  = 1'bx;
    chan_tdata   = 'x;
    chan_tuser   = 'x;
    chan_tlast   = 1'bx;
    rx_tvalid    = 1'bx;
    rx_tdata     = 'x;
    rx_tuser     = 'x;
    rx_tlast     = 1'bx;
    prior_tvalid = 1'bx;
    prior_tdata  = 'x;
    prior_tuser  = 'x;
    prior_tlast  = 1'bx;
    llr_tready   = 1'bx;

    repeat (RESET_CYCLES) @(negedge clk);
    idle_inputs();
    rst_n = 1'b1;

    // first cycle after reset
    do @(negedge clk); while (in_reset);
    if ({chan_tready, rx_tready, prior_tready, pready} !== 4'b1111)
      fail($sformatf("first cycle after reset: TREADY %b%b%b PREADY %b, expected all high",
                     chan_tready, rx_tready, prior_tready, pready));
    if ({irq, llr_tvalid} !== 2'b00)
      fail($sformatf("first cycle after reset: irq %b TVALID %b, expected low", irq, llr_tvalid));

    repeat (IDLE_CYCLES) @(negedge clk);

    apb_read(REG_ID, value, err);
    if (value !== ID_VALUE || err !== 1'b0)
      fail($sformatf("ID read %h PSLVERR %b, expected %h and 0", value, err, ID_VALUE));
    apb_read(REG_UNMAPPED, value, err);
    if (err !== 1'b1) fail($sformatf("unmapped read gave PSLVERR %b, expected 1", err));
    repeat (8) @(negedge clk);

    for (int index = 0; index < OUTPUTS; index++)
      if (unknown_cycles[index] != 0)
        fail($sformatf("%s unknown in %0d cycles after reset, first at cycle %0d",
                       OUTPUT_NAMES[index], unknown_cycles[index], first_unknown[index]));

    if (errors == 0) begin
      $display("PASS reset_from_x (%0d cycles checked after reset)", cycle - RESET_CYCLES);
      $finish;
    end
    $display("FAIL reset_from_x: %0d errors", errors);
    $fatal(1, "FAIL reset_from_x");
  end

  initial begin
    #10000;
    $fatal(1, "FAIL reset_from_x: time limit");
  end

endmodule
