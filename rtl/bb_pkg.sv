// Butterbur-MIMO shared definitions
package bb_pkg;

  // configuration
  typedef struct packed {
    int unsigned k;                // survivors per level
    int unsigned window;           // Schnorr-Euchner children per parent
    int unsigned levels;           // real tree levels
    int unsigned antennas;         // receive antennas
    int unsigned max_bits_axis;    // bits per PAM axis
    int unsigned subcarriers;      // rows per channel-memory bank
    int unsigned skid_depth;       // data beats in the output buffer
    int unsigned desc_depth;       // descriptor queue entries
    int unsigned level_latency;    // cycles per K-best level
  } bb_cfg_t;

  localparam bb_cfg_t BB_CFG_PRODUCT = '{
    k:             16,
    window:        16,
    levels:        8,
    antennas:      8,
    max_bits_axis: 6,
    subcarriers:   4096,
    skid_depth:    64,
    desc_depth:    4,
    level_latency: 14
  };

  // Formal proofs and reduced-size layout run on this one. Word widths stay
  // those of the product because the port structs below fix them. The level
  // latency is the least a K = 2 level takes, so L is shorter than the
  // product's (104 against 136).
  localparam bb_cfg_t BB_CFG_REDUCED = '{
    k:             2,
    window:        2,
    levels:        8,
    antennas:      8,
    max_bits_axis: 6,
    subcarriers:   16,
    skid_depth:    4,
    desc_depth:    2,
    level_latency: 10
  };

  // word widths
  localparam int unsigned BB_SAMPLE_W = 16;  // input I or Q, Q1.15
  localparam int unsigned BB_G_W      = 16;  // noise scale mantissa, UQ8.8
  localparam int unsigned BB_G_EXP_W  = 3;   // noise scale exponent, g = mantissa * 2^exponent
  localparam int unsigned BB_A_W      = 20;  // scaled channel columns
  localparam int unsigned BB_R_W      = 21;  // R entries
  localparam int unsigned BB_R_FRAC   = 10;  // fraction bits of scaled columns, R, y~ and residuals
  localparam int unsigned BB_QH_W     = 16;  // Q^H entries, 14 fraction bits
  localparam int unsigned BB_RES_W    = 22;  // y~ and residuals
  localparam int unsigned BB_METRIC_W = 20;  // metric parts, 4 fraction bits
  localparam int unsigned BB_LLR_W    = 8;
  localparam int unsigned BB_SC_W     = 12;  // subcarrier index
  localparam int unsigned BB_SYM_W    = 12;  // symbol number
  localparam int unsigned BB_PKT_W    = 8;   // packet id
  localparam int unsigned BB_NSC_W    = 13;  // subcarrier count 1..4096
  localparam int unsigned BB_NSYM_W   = 16;  // symbol count
  localparam int unsigned BB_TIME_W   = 64;
  localparam int unsigned BB_MOD_W    = 3;
  localparam int unsigned BB_STREAMS  = 4;
  localparam int unsigned BB_ANTENNAS = BB_CFG_PRODUCT.antennas;  // receive antennas of the array
  localparam int unsigned BB_BEAT_ENTRIES = 4;  // complex entries of a channel beat
  localparam int unsigned BB_CHAN_GROUPS = BB_ANTENNAS / BB_BEAT_ENTRIES;  // channel beats a column
  localparam int unsigned BB_NRX_W    = 4;   // antenna count field, 4 or 8
  localparam int unsigned BB_ROWS     = 8;   // real tree rows, 2 per stream
  localparam int unsigned BB_OFFDIAG  = 6;
  localparam int unsigned BB_K_MAX    = 16;  // largest K of any build
  localparam int unsigned BB_PARENT_W = $clog2(BB_K_MAX);

  // widths that follow from the bits per axis
  localparam int unsigned BB_BITS_AXIS        = BB_CFG_PRODUCT.max_bits_axis;
  localparam int unsigned BB_PAM_IDX_W        = BB_BITS_AXIS;       // PAM point index
  localparam int unsigned BB_PAM_POINTS       = 1 << BB_BITS_AXIS;  // points per axis
  localparam int unsigned BB_SLOTS_PER_STREAM = 2 * BB_BITS_AXIS;
  localparam int unsigned BB_SLOTS            = BB_STREAMS * BB_SLOTS_PER_STREAM;
  localparam int unsigned BB_LLR_BITS         = BB_SLOTS * BB_LLR_W;
  localparam int unsigned BB_LEVEL_PRIOR_W    = BB_BITS_AXIS * BB_LLR_W;  // raw a-priori bits per level

  // CORDIC QR
  localparam int unsigned BB_CORDIC_ITER = 16;
  localparam int unsigned BB_CORDIC_W    = 28;
  localparam int unsigned BB_CORDIC_GUARD = 4;   // fraction bits below the output words
  localparam int unsigned BB_CORDIC_KINV = 39797;  // round(2^16 / K16)

  // QAM normalization, round(2^16 / sqrt(Es)), UQ0.16
  localparam logic [15:0] BB_NORM_QPSK    = 16'd46341;
  localparam logic [15:0] BB_NORM_QAM16   = 16'd20724;
  localparam logic [15:0] BB_NORM_QAM64   = 16'd10112;
  localparam logic [15:0] BB_NORM_QAM256  = 16'd5026;
  localparam logic [15:0] BB_NORM_QAM1024 = 16'd2510;
  localparam logic [15:0] BB_NORM_QAM4096 = 16'd1254;

  // latency budget, cycles
  localparam int unsigned BB_SLICE_LAT  = 1;  // port transfer to join
  localparam int unsigned BB_INGEST_LAT = 2;  // join to channel-memory read
  localparam int unsigned BB_MEM_LAT    = 2;
  localparam int unsigned BB_ROT_LAT    = 8;
  localparam int unsigned BB_LLR_LAT    = 8;
  localparam int unsigned BB_OUT_LAT    = 3;

  // the parts that follow the level latency of a configuration
  /* verilator lint_off UNUSEDSIGNAL */  // the other fields of the configuration
  function automatic int unsigned bb_engine_latency(input bb_cfg_t cfg);
    return cfg.levels * cfg.level_latency;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int unsigned bb_lane_latency(input bb_cfg_t cfg);
    return bb_engine_latency(cfg) + BB_LLR_LAT;
  endfunction

  // L, input cycle to the output port
  function automatic int unsigned bb_latency(input bb_cfg_t cfg);
    return BB_SLICE_LAT + BB_INGEST_LAT + BB_MEM_LAT + BB_ROT_LAT + bb_lane_latency(cfg)
         + BB_OUT_LAT;
  endfunction

  // input cycle to skid-buffer write, where the timestamp is formed
  function automatic int unsigned bb_ts_delay(input bb_cfg_t cfg);
    return bb_latency(cfg) - BB_OUT_LAT + 1;
  endfunction

  // the product's figures
  localparam int unsigned BB_ENGINE_LAT = bb_engine_latency(BB_CFG_PRODUCT);
  localparam int unsigned BB_LANE_LAT   = bb_lane_latency(BB_CFG_PRODUCT);
  localparam int unsigned BB_LATENCY    = bb_latency(BB_CFG_PRODUCT);
  localparam int unsigned BB_TS_DELAY   = bb_ts_delay(BB_CFG_PRODUCT);

  // sorted QR, from its acceptance of a matrix to the row write
  localparam int unsigned BB_QR_MAX_LAT = 190;

  // cycles past 2 N_sc of READY after which a bank holder's data is overdue
  localparam int unsigned BB_DATA_LATE = 256;

  // descriptor antenna counts
  localparam logic [BB_NRX_W-1:0] BB_NRX_4 = 4'd4;
  localparam logic [BB_NRX_W-1:0] BB_NRX_8 = 4'd8;

  // a-priori wait limit, register PRIOR_WAIT
  localparam int unsigned BB_PRIOR_WAIT_W = 16;
  localparam logic [BB_PRIOR_WAIT_W-1:0] BB_PRIOR_WAIT_RESET = 16'h0100;

  // modulation
  typedef enum logic [BB_MOD_W-1:0] {
    BB_QPSK    = 3'd0,
    BB_QAM16   = 3'd1,
    BB_QAM64   = 3'd2,
    BB_QAM256  = 3'd3,
    BB_QAM1024 = 3'd4,
    BB_QAM4096 = 3'd5
  } bb_mod_e;

  // codes above this one are refused at the descriptor push
  localparam logic [BB_MOD_W-1:0] BB_MOD_MAX = BB_QAM4096;

  // complex sample, re in the low half
  typedef struct packed {
    logic signed [BB_SAMPLE_W-1:0] im;
    logic signed [BB_SAMPLE_W-1:0] re;
  } bb_cplx_t;

  // shadowed detection settings
  typedef struct packed {
    logic [2:0] apriori_scale;
    logic [6:0] clip;
    logic [3:0] llr_shift;
    logic       llr_extrinsic;
    logic       norm_linf;
  } bb_settings_t;

  localparam bb_settings_t BB_SETTINGS_RESET = '{
    apriori_scale: 3'd2,
    clip:          7'd127,
    llr_shift:     4'd2,
    llr_extrinsic: 1'b0,
    norm_linf:     1'b0
  };

  // packet descriptor
  typedef struct packed {
    logic                                qr_mmse;   // 1 MMSE-regularized QR
    logic [BB_TIME_W-1:0]                deadline;
    logic [BB_G_EXP_W-1:0]               g_exp;
    logic [BB_G_W-1:0]                   g;
    logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods;      // user stream order
    logic [BB_NRX_W-1:0]                 n_rx;      // 4 or 8
    logic [2:0]                          n_streams; // 1..4
    logic [BB_NSYM_W-1:0]                n_sym;
    logic [BB_NSC_W-1:0]                 n_sc;
    logic [BB_PKT_W-1:0]                 pkt_id;
  } bb_desc_t;

  // port TUSER layouts
  typedef struct packed {
    logic                group;   // 0 antennas 0 to 3, 1 antennas 4 to 7
    logic [BB_PKT_W-1:0] pkt_id;
    logic [1:0]          column;
    logic [BB_SC_W-1:0]  subcarrier;
  } bb_chan_user_t;

  typedef struct packed {
    logic                apriori;
    logic [BB_PKT_W-1:0] pkt_id;
    logic [BB_SYM_W-1:0] symbol;
    logic [BB_SC_W-1:0]  subcarrier;
  } bb_rx_user_t;

  typedef struct packed {
    logic [BB_PKT_W-1:0] pkt_id;
    logic [BB_SYM_W-1:0] symbol;
    logic [BB_SC_W-1:0]  subcarrier;
  } bb_prior_user_t;

  typedef struct packed {
    logic [2:0] reserved;
    logic       apriori_used;
    logic       apriori_err;
    logic       index_err;
    logic       not_ready;
    logic       marker;
  } bb_flags_t;

  typedef struct packed {
    logic [BB_TIME_W-1:0] timestamp;
    bb_flags_t            flags;
    logic [BB_PKT_W-1:0]  pkt_id;
    logic [BB_SYM_W-1:0]  symbol;
    logic [BB_SC_W-1:0]   subcarrier;
  } bb_llr_user_t;

  // overrun marker payload, low bits of TDATA
  typedef struct packed {
    logic [BB_SYM_W-1:0] last_symbol;
    logic [3:0]          pad1;
    logic [BB_PKT_W-1:0] last_pkt;
    logic [3:0]          pad0;
    logic [BB_SYM_W-1:0] first_symbol;
    logic [BB_PKT_W-1:0] first_pkt;
    logic [31:0]         count;
  } bb_marker_t;

  // per-vector metadata that travels to the output
  typedef struct packed {
    bb_flags_t           flags;
    logic                last;
    logic [BB_PKT_W-1:0] pkt_id;
    logic [BB_SYM_W-1:0] symbol;
    logic [BB_SC_W-1:0]  subcarrier;
  } bb_meta_t;

  // ingest to sorted QR, one subcarrier, h[column][antenna]
  typedef struct packed {
    logic                                qr_mmse;  // 1 MMSE-regularized QR
    logic [BB_STREAMS-1:0][BB_ANTENNAS-1:0] [2*BB_SAMPLE_W-1:0] h;  // absent antennas zero
    logic [BB_NRX_W-1:0]                 n_rx;
    logic [2:0]                          n_streams;
    logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods;
    logic [BB_G_W-1:0]                   g;
    logic [BB_G_EXP_W-1:0]               g_exp;
    logic                                bank;
    logic [BB_SC_W-1:0]                  addr;
  } bb_qr_req_t;

  // one channel-memory row
  typedef struct packed {
    logic [BB_STREAMS-1:0]               zero_diag;
    logic [BB_STREAMS-1:0][BB_MOD_W-1:0] mods;       // sorted order
    logic [BB_STREAMS-1:0][1:0]          perm;       // user column of sorted k
    logic [BB_STREAMS-1:0][BB_ANTENNAS-1:0][2*BB_QH_W-1:0] qh;  // qh[k][i]
    logic [BB_OFFDIAG-1:0][2*BB_R_W-1:0] r_off;      // (0,1) (0,2) (0,3) (1,2) (1,3) (2,3)
    logic [BB_STREAMS-1:0][BB_R_W-1:0]   r_diag;
  } bb_chan_row_t;

  localparam int unsigned BB_ROW_W = $bits(bb_chan_row_t);

  // sorted QR to channel memory
  typedef struct packed {
    bb_chan_row_t       row;
    logic               bank;
    logic [BB_SC_W-1:0] addr;
  } bb_qr_rsp_t;

  // ingest to channel memory read and rotation
  typedef struct packed {
    logic [BB_ANTENNAS-1:0][2*BB_SAMPLE_W-1:0] y;  // absent antennas zero
    logic [BB_LLR_BITS-1:0] prior;      // user slot order
    bb_meta_t               meta;
    bb_settings_t           settings;
    logic [2:0]             n_streams;
    logic [BB_G_W-1:0]      g;
    logic [BB_G_EXP_W-1:0]  g_exp;
    logic                   bank;
    logic                   read_en;    // bank READY or ACTIVE and index in range
    logic                   lane;
  } bb_vec_t;

  // rotation to a detection lane
  typedef struct packed {
    logic [BB_ROWS-1:0][BB_RES_W-1:0]         ytil;         // row 2k+axis, axis 1 = Q
    logic [BB_STREAMS-1:0][BB_R_W-1:0]        r_diag;
    logic [BB_OFFDIAG-1:0][2*BB_R_W-1:0]      r_off;
    logic [BB_STREAMS-1:0][BB_MOD_W-1:0]      mods;         // sorted order
    logic [BB_STREAMS-1:0]                    zero_diag;
    logic [BB_STREAMS-1:0][1:0]               perm;
    logic [2:0]                               n_streams;
    logic [BB_ROWS-1:0][BB_LEVEL_PRIOR_W-1:0] level_prior;  // row 2k+axis
    logic [BB_LLR_BITS-1:0]                   prior;        // user slot order
    bb_settings_t                             settings;
    bb_meta_t                                 meta;
  } bb_lane_req_t;

  // detection lane to output
  typedef struct packed {
    logic [BB_LLR_BITS-1:0] llr;
    bb_meta_t               meta;
  } bb_lane_rsp_t;

  // K-best survivor
  typedef struct packed {
    logic [BB_ROWS-1:0][BB_RES_W-1:0] b;   // residual per real row
    logic [BB_METRIC_W-1:0]           a;   // a-priori part
    logic [BB_METRIC_W-1:0]           c;   // channel part
    logic                             valid;
  } bb_surv_t;

  // Per-level record for the survivor memory. The parent field is sized for
  // the largest K, and a smaller build leaves its upper bits zero.
  typedef struct packed {
    logic [BB_PAM_IDX_W-1:0] symbol;  // PAM index chosen at this level
    logic [BB_PARENT_W-1:0]  parent;  // position in the previous list
  } bb_surv_rec_t;

  // event pulses toward the timing controller
  typedef enum logic [3:0] {
    BB_EV_NOT_READY      = 4'd0,
    BB_EV_FRAMING_DROP   = 4'd1,
    BB_EV_CHANNEL_DROP   = 4'd2,
    BB_EV_DEADLINE_MISS  = 4'd3,
    BB_EV_INDEX_ERROR    = 4'd4,
    BB_EV_CHANNEL_LENGTH = 4'd5,
    BB_EV_APRIORI_ERROR  = 4'd6,
    BB_EV_OVERRUN        = 4'd7,
    BB_EV_QUEUE_OVERFLOW = 4'd8,
    BB_EV_DESC_INVALID   = 4'd9,
    BB_EV_PACKET_SKIPPED = 4'd10
  } bb_event_e;

  localparam int unsigned BB_EVENTS = 11;

  typedef struct packed {
    logic                packet_skipped;
    logic                desc_invalid;
    logic                queue_overflow;
    logic                overrun;          // one per dropped vector
    logic                apriori_error;
    logic                channel_length;
    logic                index_error;
    logic                deadline_miss;
    logic                channel_drop;     // one per dropped channel packet
    logic                framing_drop_chan;
    logic                framing_drop_vec;
    logic                not_ready;
  } bb_events_t;

  typedef struct packed {
    logic [BB_PKT_W-1:0] pkt_id;
    logic [3:0]          code;
  } bb_last_event_t;

  // bits per PAM axis of a modulation
  function automatic logic [2:0] bb_bits_per_axis(input logic [BB_MOD_W-1:0] mod);
    case (mod)
      BB_QPSK:    return 3'd1;
      BB_QAM16:   return 3'd2;
      BB_QAM64:   return 3'd3;
      BB_QAM256:  return 3'd4;
      BB_QAM1024: return 3'd5;
      default:    return 3'd6;
    endcase
  endfunction

  function automatic logic [15:0] bb_qam_norm(input logic [BB_MOD_W-1:0] mod);
    case (mod)
      BB_QPSK:    return BB_NORM_QPSK;
      BB_QAM16:   return BB_NORM_QAM16;
      BB_QAM64:   return BB_NORM_QAM64;
      BB_QAM256:  return BB_NORM_QAM256;
      BB_QAM1024: return BB_NORM_QAM1024;
      default:    return BB_NORM_QAM4096;
    endcase
  endfunction

endpackage
