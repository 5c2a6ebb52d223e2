// Reduced top under proof, with every input free
module bb_mimo_formal
  import bb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,

    input logic                                     s_axis_chan_tvalid,
    input logic [BB_BEAT_ENTRIES*2*BB_SAMPLE_W-1:0] s_axis_chan_tdata,
    input logic [        $bits(bb_chan_user_t)-1:0] s_axis_chan_tuser,
    input logic                                     s_axis_chan_tlast,

    input logic                                             s_axis_rx_tvalid,
    input logic [BB_CFG_REDUCED.antennas*2*BB_SAMPLE_W-1:0] s_axis_rx_tdata,
    input logic [                  $bits(bb_rx_user_t)-1:0] s_axis_rx_tuser,
    input logic                                             s_axis_rx_tlast,

    input logic                              s_axis_prior_tvalid,
    input logic [           BB_LLR_BITS-1:0] s_axis_prior_tdata,
    input logic [$bits(bb_prior_user_t)-1:0] s_axis_prior_tuser,
    input logic                              s_axis_prior_tlast,

    input logic m_axis_llr_tready
);

  // outputs are read only by the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  logic [                    31:0] prdata;
  logic                            pready;
  logic                            pslverr;
  logic                            irq;
  logic                            s_axis_chan_tready;
  logic                            s_axis_rx_tready;
  logic                            s_axis_prior_tready;
  logic                            m_axis_llr_tvalid;
  logic [         BB_LLR_BITS-1:0] m_axis_llr_tdata;
  logic [$bits(bb_llr_user_t)-1:0] m_axis_llr_tuser;
  logic                            m_axis_llr_tlast;
  /* verilator lint_on UNUSEDSIGNAL */

  bb_mimo_top_reduced u_dut (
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
      .s_axis_chan_tvalid (s_axis_chan_tvalid),
      .s_axis_chan_tready (s_axis_chan_tready),
      .s_axis_chan_tdata  (s_axis_chan_tdata),
      .s_axis_chan_tuser  (s_axis_chan_tuser),
      .s_axis_chan_tlast  (s_axis_chan_tlast),
      .s_axis_rx_tvalid   (s_axis_rx_tvalid),
      .s_axis_rx_tready   (s_axis_rx_tready),
      .s_axis_rx_tdata    (s_axis_rx_tdata),
      .s_axis_rx_tuser    (s_axis_rx_tuser),
      .s_axis_rx_tlast    (s_axis_rx_tlast),
      .s_axis_prior_tvalid(s_axis_prior_tvalid),
      .s_axis_prior_tready(s_axis_prior_tready),
      .s_axis_prior_tdata (s_axis_prior_tdata),
      .s_axis_prior_tuser (s_axis_prior_tuser),
      .s_axis_prior_tlast (s_axis_prior_tlast),
      .m_axis_llr_tvalid  (m_axis_llr_tvalid),
      .m_axis_llr_tready  (m_axis_llr_tready),
      .m_axis_llr_tdata   (m_axis_llr_tdata),
      .m_axis_llr_tuser   (m_axis_llr_tuser),
      .m_axis_llr_tlast   (m_axis_llr_tlast)
  );

  // Reset is held in the first cycle. Later resets are free, so every
  // property must also hold from a reset in mid-run.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

endmodule
