// Top level in the reduced configuration, for lint, proofs and reduced-size layout
module bb_mimo_top_reduced
  import bb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic [11:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    output logic irq,

    // channel estimates
    input  logic                                     s_axis_chan_tvalid,
    output logic                                     s_axis_chan_tready,
    input  logic [BB_BEAT_ENTRIES*2*BB_SAMPLE_W-1:0] s_axis_chan_tdata,
    input  logic [        $bits(bb_chan_user_t)-1:0] s_axis_chan_tuser,
    input  logic                                     s_axis_chan_tlast,

    // received vectors
    input  logic                                             s_axis_rx_tvalid,
    output logic                                             s_axis_rx_tready,
    input  logic [BB_CFG_REDUCED.antennas*2*BB_SAMPLE_W-1:0] s_axis_rx_tdata,
    input  logic [                  $bits(bb_rx_user_t)-1:0] s_axis_rx_tuser,
    input  logic                                             s_axis_rx_tlast,

    // a-priori LLRs
    input  logic                              s_axis_prior_tvalid,
    output logic                              s_axis_prior_tready,
    input  logic [           BB_LLR_BITS-1:0] s_axis_prior_tdata,
    input  logic [$bits(bb_prior_user_t)-1:0] s_axis_prior_tuser,
    input  logic                              s_axis_prior_tlast,

    // LLRs
    output logic                            m_axis_llr_tvalid,
    input  logic                            m_axis_llr_tready,
    output logic [         BB_LLR_BITS-1:0] m_axis_llr_tdata,
    output logic [$bits(bb_llr_user_t)-1:0] m_axis_llr_tuser,
    output logic                            m_axis_llr_tlast
);

  bb_mimo_top #(
      .CFG(BB_CFG_REDUCED)
  ) u_top (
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

endmodule
