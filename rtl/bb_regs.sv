// APB register block
//
// Decodes APB4 accesses, which complete in the cycle PENABLE is high, into the
// control, settings, time and descriptor staging registers. Read data and
// PSLVERR are registered in the setup phase, so nothing on the APB outputs
// depends on the APB inputs of the same cycle. Event pulses set
// sticky STATUS bits, update LAST_EVENT and feed saturating counters in the
// cycle they arrive, so a W1C or a counter clear in the same cycle loses to
// the event. The time load leaves as a registered pulse. The descriptor push
// is decoded in the access cycle, so the queue holds the descriptor from the
// end of that cycle, when the write takes effect.
module bb_regs
  import bb_pkg::*;
#(
    parameter bb_cfg_t CFG = BB_CFG_PRODUCT
) (
    input  logic                                             clk,
    // the assertions use rst_n in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic         [               11:0]               paddr,
    input  logic                                             psel,
    input  logic                                             penable,
    input  logic                                             pwrite,
    input  logic         [               31:0]               pwdata,
    input  logic         [                3:0]               pstrb,
    input  logic         [                2:0]               pprot,
    output logic         [               31:0]               prdata,
    output logic                                             pready,
    output logic                                             pslverr,
    output logic                                             irq,
    output logic                                             enable,
    output bb_settings_t                                     settings,
    output logic         [BB_PRIOR_WAIT_W-1:0]               prior_wait,
    output logic                                             desc_push,
    output bb_desc_t                                         desc,
    output logic                                             time_load,
    output logic         [      BB_TIME_W-1:0]               time_load_value,
    input  logic         [      BB_TIME_W-1:0]               time_base,
    input  logic         [                2:0]               queue_count,
    input  bb_events_t                                       events,
    input  logic         [      BB_EVENTS-1:0][BB_PKT_W-1:0] event_pkt
);

  localparam int unsigned WORD_ADDR_W = 10;
  localparam int unsigned COUNT_W = 32;
  localparam logic [15:0] ID_BLOCK_CODE = 16'h424D;
  localparam logic [7:0] ID_VERSION_MAJOR = 8'd3;
  localparam logic [7:0] ID_VERSION_MINOR = 8'd1;
  localparam logic [31:0] ID_VALUE = {ID_BLOCK_CODE, ID_VERSION_MAJOR, ID_VERSION_MINOR};

  // word addresses (byte offset / 4)
  localparam logic [WORD_ADDR_W-1:0] A_ID = 10'h000;
  localparam logic [WORD_ADDR_W-1:0] A_CTRL = 10'h001;
  localparam logic [WORD_ADDR_W-1:0] A_SETTINGS = 10'h002;
  localparam logic [WORD_ADDR_W-1:0] A_PRIOR_WAIT = 10'h003;
  localparam logic [WORD_ADDR_W-1:0] A_TIME_LO = 10'h004;
  localparam logic [WORD_ADDR_W-1:0] A_TIME_HI = 10'h005;
  localparam logic [WORD_ADDR_W-1:0] A_TIME_LOAD_LO = 10'h006;
  localparam logic [WORD_ADDR_W-1:0] A_TIME_LOAD_HI = 10'h007;
  localparam logic [WORD_ADDR_W-1:0] A_TIME_CMD = 10'h008;
  localparam logic [WORD_ADDR_W-1:0] A_DESC_ID = 10'h010;
  localparam logic [WORD_ADDR_W-1:0] A_DESC_NSC = 10'h011;
  localparam logic [WORD_ADDR_W-1:0] A_DESC_NSYM = 10'h012;
  localparam logic [WORD_ADDR_W-1:0] A_DESC_STREAMS = 10'h013;
  localparam logic [WORD_ADDR_W-1:0] A_DESC_G = 10'h014;
  localparam logic [WORD_ADDR_W-1:0] A_DESC_DEADLINE_LO = 10'h015;
  localparam logic [WORD_ADDR_W-1:0] A_DESC_DEADLINE_HI = 10'h016;
  localparam logic [WORD_ADDR_W-1:0] A_DESC_NRX = 10'h017;
  localparam logic [WORD_ADDR_W-1:0] A_DESC_PUSH = 10'h018;
  localparam logic [WORD_ADDR_W-1:0] A_QUEUE_STATUS = 10'h019;
  localparam logic [WORD_ADDR_W-1:0] A_STATUS = 10'h020;
  localparam logic [WORD_ADDR_W-1:0] A_IRQ_ENABLE = 10'h021;
  localparam logic [WORD_ADDR_W-1:0] A_LAST_EVENT = 10'h024;
  localparam logic [WORD_ADDR_W-1:0] A_COUNT_FIRST = 10'h028;
  localparam logic [WORD_ADDR_W-1:0] A_COUNT_LAST = A_COUNT_FIRST + WORD_ADDR_W'(BB_EVENTS - 1);

  // field positions
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_CLEAR = 1;
  localparam int unsigned SET_NORM = 0;
  localparam int unsigned SET_MODE = 1;
  localparam int unsigned SET_SHIFT = 4;
  localparam int unsigned SET_CLIP = 8;
  localparam int unsigned SET_SCALE = 16;
  localparam int unsigned STREAMS_MOD = 4;
  localparam int unsigned STREAMS_MOD_STEP = 4;
  localparam int unsigned G_EXP = 16;
  localparam int unsigned NRX_QR_MODE = 8;
  localparam int unsigned LAST_PKT = 8;

  logic                                                 unused_byte;
  logic                                                 setup_any;
  logic                                                 setup;
  logic                                                 access;
  logic                                                 write;
  logic                                                 read_setup;
  logic           [      WORD_ADDR_W-1:0]               word;
  logic                                                 mapped;
  logic                                                 count_sel;
  logic           [$clog2(BB_EVENTS)-1:0]               count_index;

  logic                                                 enable_q;
  bb_settings_t                                         settings_q;
  logic           [  BB_PRIOR_WAIT_W-1:0]               prior_wait_q;
  logic           [                 31:0]               time_hi_q;
  logic           [                 31:0]               load_lo_q;
  logic           [                 31:0]               load_hi_q;
  logic           [         BB_PKT_W-1:0]               desc_id_q;
  logic           [         BB_NSC_W-1:0]               desc_nsc_q;
  logic           [        BB_NSYM_W-1:0]               desc_nsym_q;
  logic           [                  2:0]               desc_streams_q;
  logic           [       BB_STREAMS-1:0][BB_MOD_W-1:0] desc_mods_q;
  logic           [           BB_G_W-1:0]               desc_g_q;
  logic           [       BB_G_EXP_W-1:0]               desc_g_exp_q;
  logic           [                 31:0]               desc_deadline_lo_q;
  logic           [                 31:0]               desc_deadline_hi_q;
  logic           [         BB_NRX_W-1:0]               desc_nrx_q;
  logic                                                 desc_mmse_q;
  logic           [        BB_EVENTS-1:0]               status_q;
  logic           [        BB_EVENTS-1:0]               irq_enable_q;
  bb_last_event_t                                       last_event_q;
  logic           [        BB_EVENTS-1:0][ COUNT_W-1:0] count_q;

  logic           [        BB_EVENTS-1:0]               hit;
  logic           [        BB_EVENTS-1:0][         1:0] increment;
  logic                                                 counter_clear;
  logic           [                  3:0]               lowest_code;
  logic           [         BB_PKT_W-1:0]               lowest_pkt;
  logic           [                 31:0]               read_data;
  logic           [                 31:0]               prdata_q;
  logic                                                 pslverr_q;

  // APB decode
  assign setup_any = psel && !penable;
  assign setup = rst_n && setup_any;
  assign access = rst_n && psel && penable;
  assign write = access && pwrite;
  assign read_setup = setup && !pwrite;
  assign word = paddr[11:2];
  assign unused_byte = ^paddr[1:0];
  assign count_sel = (word >= A_COUNT_FIRST) && (word <= A_COUNT_LAST);
  assign count_index = $clog2(BB_EVENTS)'(word - A_COUNT_FIRST);

  always_comb begin
    case (word)
      A_ID, A_CTRL, A_SETTINGS, A_PRIOR_WAIT, A_TIME_LO, A_TIME_HI, A_TIME_LOAD_LO, A_TIME_LOAD_HI,
      A_TIME_CMD, A_DESC_ID, A_DESC_NSC, A_DESC_NSYM, A_DESC_STREAMS, A_DESC_G, A_DESC_DEADLINE_LO,
      A_DESC_DEADLINE_HI, A_DESC_NRX, A_DESC_PUSH, A_QUEUE_STATUS, A_STATUS, A_IRQ_ENABLE,
      A_LAST_EVENT:
      mapped = 1'b1;
      default: mapped = count_sel;
    endcase
  end

  // read data and error, captured in the setup phase
  // These two flops have no reset on purpose. A host may place the setup
  // phase in the last cycle of reset, and the access then completes in the
  // first cycle after reset, so the capture has to run in reset as well. The
  // registers read there hold their reset values.
  always_ff @(posedge clk) begin
    prdata_q  <= (setup_any && !pwrite) ? read_data : '0;
    pslverr_q <= setup_any && !mapped;
  end

  assign pready  = rst_n;
  assign pslverr = pslverr_q;
  assign prdata  = prdata_q;

  // events by code
  always_comb begin
    hit = '0;
    increment = '0;
    hit[BB_EV_NOT_READY] = events.not_ready;
    hit[BB_EV_FRAMING_DROP] = events.framing_drop_vec || events.framing_drop_chan;
    hit[BB_EV_CHANNEL_DROP] = events.channel_drop;
    hit[BB_EV_DEADLINE_MISS] = events.deadline_miss;
    hit[BB_EV_INDEX_ERROR] = events.index_error;
    hit[BB_EV_CHANNEL_LENGTH] = events.channel_length;
    hit[BB_EV_APRIORI_ERROR] = events.apriori_error;
    hit[BB_EV_OVERRUN] = events.overrun;
    hit[BB_EV_QUEUE_OVERFLOW] = events.queue_overflow;
    hit[BB_EV_DESC_INVALID] = events.desc_invalid;
    hit[BB_EV_PACKET_SKIPPED] = events.packet_skipped;
    for (int code = 0; code < BB_EVENTS; code++) begin
      increment[code] = {1'b0, hit[code]};
    end
    increment[BB_EV_FRAMING_DROP] = 2'(events.framing_drop_vec) + 2'(events.framing_drop_chan);
  end

  always_comb begin
    lowest_code = '0;
    lowest_pkt  = '0;
    for (int code = BB_EVENTS - 1; code >= 0; code--) begin
      if (hit[code]) begin
        lowest_code = 4'(code);
        lowest_pkt  = event_pkt[code];
      end
    end
  end

  assign counter_clear = write && (word == A_CTRL) && pwdata[CTRL_CLEAR];

  // read mux
  always_comb begin
    read_data = '0;
    case (word)
      A_ID: read_data = ID_VALUE;
      A_CTRL: read_data[CTRL_ENABLE] = enable_q;
      A_SETTINGS: begin
        read_data[SET_NORM] = settings_q.norm_linf;
        read_data[SET_MODE] = settings_q.llr_extrinsic;
        read_data[SET_SHIFT+:4] = settings_q.llr_shift;
        read_data[SET_CLIP+:7] = settings_q.clip;
        read_data[SET_SCALE+:3] = settings_q.apriori_scale;
      end
      A_PRIOR_WAIT: read_data[BB_PRIOR_WAIT_W-1:0] = prior_wait_q;
      A_TIME_LO: read_data = time_base[31:0];
      A_TIME_HI: read_data = time_hi_q;
      A_TIME_LOAD_LO: read_data = load_lo_q;
      A_TIME_LOAD_HI: read_data = load_hi_q;
      A_DESC_ID: read_data[BB_PKT_W-1:0] = desc_id_q;
      A_DESC_NSC: read_data[BB_NSC_W-1:0] = desc_nsc_q;
      A_DESC_NSYM: read_data[BB_NSYM_W-1:0] = desc_nsym_q;
      A_DESC_STREAMS: begin
        read_data[2:0] = desc_streams_q;
        for (int stream = 0; stream < BB_STREAMS; stream++) begin
          read_data[STREAMS_MOD+STREAMS_MOD_STEP*stream+:BB_MOD_W] = desc_mods_q[stream];
        end
      end
      A_DESC_G: begin
        read_data[BB_G_W-1:0] = desc_g_q;
        read_data[G_EXP+:BB_G_EXP_W] = desc_g_exp_q;
      end
      A_DESC_DEADLINE_LO: read_data = desc_deadline_lo_q;
      A_DESC_DEADLINE_HI: read_data = desc_deadline_hi_q;
      A_DESC_NRX: begin
        read_data[BB_NRX_W-1:0] = desc_nrx_q;
        read_data[NRX_QR_MODE] = desc_mmse_q;
      end
      A_QUEUE_STATUS: read_data[2:0] = queue_count;
      A_STATUS: read_data[BB_EVENTS-1:0] = status_q;
      A_IRQ_ENABLE: read_data[BB_EVENTS-1:0] = irq_enable_q;
      A_LAST_EVENT: begin
        read_data[3:0] = last_event_q.code;
        read_data[LAST_PKT+:BB_PKT_W] = last_event_q.pkt_id;
      end
      default: begin
        if (count_sel) begin
          for (int code = 0; code < BB_EVENTS; code++) begin
            if (count_index == $clog2(BB_EVENTS)'(code)) read_data = count_q[code];
          end
        end
      end
    endcase
  end

  // control, settings and staging
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b1;
      settings_q <= BB_SETTINGS_RESET;
      prior_wait_q <= BB_PRIOR_WAIT_RESET;
      time_hi_q <= '0;
      load_lo_q <= '0;
      load_hi_q <= '0;
      desc_id_q <= '0;
      desc_nsc_q <= '0;
      desc_nsym_q <= '0;
      desc_streams_q <= '0;
      desc_mods_q <= '0;
      desc_g_q <= '0;
      desc_g_exp_q <= '0;
      desc_deadline_lo_q <= '0;
      desc_deadline_hi_q <= '0;
      desc_nrx_q <= BB_NRX_4;
      desc_mmse_q <= 1'b0;
      irq_enable_q <= '0;
      time_load <= 1'b0;
    end else begin
      time_load <= write && (word == A_TIME_CMD) && pwdata[0];

      if (read_setup && (word == A_TIME_LO)) begin
        time_hi_q <= time_base[63:32];
      end

      if (write) begin
        case (word)
          A_CTRL: enable_q <= pwdata[CTRL_ENABLE];
          A_SETTINGS: begin
            settings_q.norm_linf <= pwdata[SET_NORM];
            settings_q.llr_extrinsic <= pwdata[SET_MODE];
            settings_q.llr_shift <= pwdata[SET_SHIFT+:4];
            settings_q.clip <= pwdata[SET_CLIP+:7];
            settings_q.apriori_scale <= pwdata[SET_SCALE+:3];
          end
          A_PRIOR_WAIT: prior_wait_q <= pwdata[BB_PRIOR_WAIT_W-1:0];
          A_TIME_LOAD_LO: load_lo_q <= pwdata;
          A_TIME_LOAD_HI: load_hi_q <= pwdata;
          A_DESC_ID: desc_id_q <= pwdata[BB_PKT_W-1:0];
          A_DESC_NSC: desc_nsc_q <= pwdata[BB_NSC_W-1:0];
          A_DESC_NSYM: desc_nsym_q <= pwdata[BB_NSYM_W-1:0];
          A_DESC_STREAMS: begin
            desc_streams_q <= pwdata[2:0];
            for (int stream = 0; stream < BB_STREAMS; stream++) begin
              desc_mods_q[stream] <= pwdata[STREAMS_MOD+STREAMS_MOD_STEP*stream+:BB_MOD_W];
            end
          end
          A_DESC_G: begin
            desc_g_q <= pwdata[BB_G_W-1:0];
            desc_g_exp_q <= pwdata[G_EXP+:BB_G_EXP_W];
          end
          A_DESC_DEADLINE_LO: desc_deadline_lo_q <= pwdata;
          A_DESC_DEADLINE_HI: desc_deadline_hi_q <= pwdata;
          A_DESC_NRX: begin
            desc_nrx_q <= pwdata[BB_NRX_W-1:0];
            desc_mmse_q <= pwdata[NRX_QR_MODE];
          end
          A_IRQ_ENABLE: irq_enable_q <= pwdata[BB_EVENTS-1:0];
          default: ;
        endcase
      end
    end
  end

  // status, last event, interrupt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      last_event_q <= '0;
      irq <= 1'b0;
    end else begin
      if (write && (word == A_STATUS)) begin
        status_q <= (status_q & ~pwdata[BB_EVENTS-1:0]) | hit;
      end else begin
        status_q <= status_q | hit;
      end
      if (|hit) begin
        last_event_q.code   <= lowest_code;
        last_event_q.pkt_id <= lowest_pkt;
      end
      irq <= |(status_q & irq_enable_q);
    end
  end

  // event counters
  for (genvar code = 0; code < BB_EVENTS; code++) begin : g_count
    logic [COUNT_W-1:0] base;
    logic [  COUNT_W:0] sum;

    assign base = counter_clear ? '0 : count_q[code];
    assign sum  = {1'b0, base} + (COUNT_W + 1)'(increment[code]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[code] <= '0;
      end else if (counter_clear || hit[code]) begin
        count_q[code] <= sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
      end
    end
  end

  // outputs
  assign desc_push = write && (word == A_DESC_PUSH) && pwdata[0];
  assign enable = enable_q;
  assign settings = settings_q;
  assign prior_wait = prior_wait_q;
  assign time_load_value = {load_hi_q, load_lo_q};
  assign desc = '{
          qr_mmse: desc_mmse_q,
          deadline: {desc_deadline_hi_q, desc_deadline_lo_q},
          g_exp: desc_g_exp_q,
          g: desc_g_q,
          mods: desc_mods_q,
          n_rx: desc_nrx_q,
          n_streams: desc_streams_q,
          n_sym: desc_nsym_q,
          n_sc: desc_nsc_q,
          pkt_id: desc_id_q
      };

  // The protection and strobe inputs are not used: every write is a full word.
  logic unused;
  assign unused = ^{pstrb, pprot, CFG, unused_byte};

`ifndef SYNTHESIS
  a_ready_out_of_reset :
  assert property (@(posedge clk) rst_n |-> pready);
  a_error_only_on_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable);
  a_data_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      prdata != '0 |-> psel && penable && !pwrite);
  // the host holds the address and direction from setup to access
  a_apb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ));
  a_push_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |=> !desc_push);
  a_load_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) time_load |=> !time_load);
  a_event_sets_status :
  assert property (@(posedge clk) disable iff (!rst_n) |hit |=> (status_q & $past(
      hit
  )) == $past(
      hit
  ));
  a_counters_saturate :
  assert property (@(posedge clk) disable iff (!rst_n) hit[BB_EV_OVERRUN] && !counter_clear
                   && (count_q[BB_EV_OVERRUN] == '1) |=> count_q[BB_EV_OVERRUN] == '1);
`endif

endmodule
