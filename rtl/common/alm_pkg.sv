// =============================================================================
// alm_pkg.sv : shared parameters, widths and job-slot types
// =============================================================================

package alm_pkg;

  // ---------------------------------------------------------------------------
  // Build parameters
  // ---------------------------------------------------------------------------

`ifdef ALM_P
  localparam int P = `ALM_P;
`else
  localparam int P = 384;
`endif

  localparam int LLR_W     = 8;
  localparam int ACC_W     = 12;
  localparam int APP_W     = 10;
  localparam int C2V_W     = 7;
  localparam int JOB_SLOTS = 8;
  localparam int HARQ_CTX  = 64;
  localparam int CB_MAX    = 160;
  localparam int CB_BUFS   = 3;

`ifdef ALM_DEC_CORES
  localparam int DEC_CORES = `ALM_DEC_CORES;
`else
  localparam int DEC_CORES = 2;
`endif

  // ---------------------------------------------------------------------------
  // Derived widths
  // ---------------------------------------------------------------------------

  localparam int SLOT_W      = $clog2(JOB_SLOTS);
  localparam int SEQ_W       = SLOT_W + 1;
  localparam int CTX_W       = $clog2(HARQ_CTX);
  localparam int CB_W        = $clog2(CB_MAX);
  localparam int CB_CNT_W    = CB_W + 1;
  localparam int BUF_W       = 2;
  localparam int ZC_W        = 9;
  localparam int COL_W       = 7;
  localparam int ROW_W       = 6;
  localparam int ITER_W      = 5;
  localparam int TBS_W       = 24;
  localparam int NRE_W       = 16;
  localparam int K_W         = 14;
  localparam int NCB_W       = 15;
  localparam int E_W         = 20;
  localparam int CLIP_W      = 7;
  localparam int OFFSET_W    = 4;
  localparam int SCR_OFFSET_W = 24;
  localparam int SB_SHIFT_W   = 2;
  localparam int TP_MRB_W     = 9;
  localparam int TP_SIZES     = 53;
  localparam int TP_SIZE_W    = 6;
  localparam int GROUP_LANES = 32;
  localparam int LANE_GROUPS = (P + GROUP_LANES - 1) / GROUP_LANES;
  localparam int GROUP_W     = (LANE_GROUPS > 1) ? $clog2(LANE_GROUPS) : 1;
  localparam int CB_WORDS    = 66;
  localparam int WORD_W      = $clog2(CB_WORDS);
  localparam int FIRST_COL   = 2;
  localparam int SYS_COLS_BG1 = 22;
  localparam int SYS_COLS_BG2 = 10;
  localparam int ROWS_BG1     = 46;
  localparam int COLS_BG1     = 68;
  localparam int COLS_BG2     = 52;
  localparam int MAX_DEGREE   = 19;
  localparam int CRC_W        = 24;
  localparam int COL_READ_LATENCY = 3;

  // Decoder cores: the dispatch registers the copy data once, and each core
  // holds at most three tokens, so the order FIFO never fills
  localparam int CORE_W           = (DEC_CORES > 1) ? $clog2(DEC_CORES) : 1;
  localparam int CORE_COL_LATENCY = COL_READ_LATENCY + 1;
  localparam int ORDER_DEPTH      = 8;
  localparam int CORE_ENTRIES     = 2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W   = 4;
  localparam int AXI_LEN_W  = 8;
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;
  localparam int AXIS_DATA_W = 64;
  localparam int AXIS_USER_W = 16;
  localparam int MAX_READS   = 16;
  localparam int BURST_BEATS = 16;

  // Record: CB counts of one byte in the header line, then one byte per CB
  localparam int RECORD_COUNT_W = 8;
  localparam int RECORD_LINES   = (CB_MAX + AXI_STRB_W - 1) / AXI_STRB_W;
  localparam int RECORD_LINE_W  = $clog2(RECORD_LINES);

  localparam int SAMPLE_W = 16;
  localparam int SCALE_W  = 8;
  localparam int FE_LLRS  = 16;
  localparam int FE_CNT_W = 5;

  // AXI IDs, one per requester
  localparam logic [AXI_ID_W-1:0] ID_DESC    = 4'd0;
  localparam logic [AXI_ID_W-1:0] ID_HARQ_RD = 4'd1;
  localparam logic [AXI_ID_W-1:0] ID_HARQ_WR = 4'd2;
  localparam logic [AXI_ID_W-1:0] ID_OUT     = 4'd3;
  localparam logic [AXI_ID_W-1:0] ID_UCI     = 4'd4;

  localparam logic [1:0] RESP_OKAY   = 2'b00;

  // SLVERR and DECERR. EXOKAY counts as OKAY, because no exclusive access is issued.
  function automatic logic resp_error(logic [1:0] resp);
    return resp[1];
  endfunction

  // ---------------------------------------------------------------------------
  // Completion status flags (record word 0)
  // ---------------------------------------------------------------------------

  localparam int STATUS_W = 16;
  typedef logic [STATUS_W-1:0] status_t;

  localparam int FLAG_TB_CRC_OK  = 0;
  localparam int FLAG_PARAM_ERR  = 1;
  localparam int FLAG_IN_SHORT   = 2;
  localparam int FLAG_IN_LONG    = 3;
  localparam int FLAG_HARQ_RD    = 4;
  localparam int FLAG_HARQ_WR    = 5;
  localparam int FLAG_HARQ_LOST  = 6;
  localparam int FLAG_OUT_WR     = 7;
  localparam int FLAG_ABORTED    = 8;
  localparam int FLAG_NEW_DATA   = 9;
  localparam int FLAG_UCI_WR     = 10;
  localparam int FLAG_TP_SAT     = 11;

  // ---------------------------------------------------------------------------
  // Job slot contents
  // ---------------------------------------------------------------------------

  // Job sequence tag: slot index in the low bits, lap bit on top
  typedef logic [SEQ_W-1:0] job_tag_t;

  // stored soft-buffer width, the descriptor's SB_FMT
  typedef logic [1:0] sb_fmt_t;

  localparam sb_fmt_t SB_FMT_8   = 2'd0;
  localparam sb_fmt_t SB_FMT_6   = 2'd1;
  localparam sb_fmt_t SB_FMT_4   = 2'd2;
  localparam sb_fmt_t SB_FMT_BAD = 2'd3;

  localparam int SB_LINES_W = 11;

  // Width of one stored line in 64-bit words. A rejected format never
  // reaches the soft-buffer units and is taken as 8 bits.
  function automatic logic [2:0] sb_line_words(sb_fmt_t format);
    unique case (format)
      SB_FMT_6:             return 3'd3;
      SB_FMT_4:             return 3'd2;
      SB_FMT_8, SB_FMT_BAD: return 3'd4;
    endcase
  endfunction

  // Beats of a stored CB of the given lines, ceil(b * lines / 8)
  function automatic logic [SB_LINES_W-1:0] sb_beat_count(logic [SB_LINES_W-1:0] lines,
                                                          sb_fmt_t format);
    logic [SB_LINES_W+1:0] triple;
    triple = (SB_LINES_W + 2)'(lines) + {lines, 1'b0} + (SB_LINES_W + 2)'(3);
    unique case (format)
      SB_FMT_6: return SB_LINES_W'(triple >> 2);
      SB_FMT_4: return SB_LINES_W'(((SB_LINES_W + 1)'(lines) + 1'b1) >> 1);
      default:  return lines;
    endcase
  endfunction

  typedef logic [CRC_W-1:0][CRC_W-1:0] crc_matrix_t;

  typedef struct packed {
    // descriptor fields
    logic [15:0]           desc_index;
    logic [TBS_W-1:0]      tbs;
    logic [NRE_W-1:0]      n_re;
    logic                  bg2;
    logic [1:0]            layers_minus_1;
    logic [1:0]            rv;
    logic                  ndi;
    logic                  et_en;
    logic                  new_ctx;
    logic [3:0]            qm;
    logic [ITER_W-1:0]     iter_max;
    logic [ZC_W-1:0]       zc;
    logic [CTX_W-1:0]      ctx;
    logic [TBS_W-1:0]      tbs_lbrm;
    logic [15:0]           rnti;
    logic [9:0]            n_id;
    logic [AXI_ADDR_W-1:0] softbuf_addr;
    logic [AXI_ADDR_W-1:0] out_addr;
    logic [AXI_ADDR_W-1:0] record_addr;
    logic [31:0]           user_tag;
    logic [SCR_OFFSET_W-1:0] scr_offset;
    sb_fmt_t               sb_fmt;
    logic [SB_SHIFT_W-1:0] sb_shift;
    logic                  tp_en;
    logic [TP_MRB_W-1:0]   tp_mrb;
    // registers sampled at setup
    logic [CLIP_W-1:0]     llr_clip;
    logic [OFFSET_W-1:0]   ms_offset;
    // derived at setup
    logic                  param_err;
    logic                  no_record;
    logic [2:0]            i_ls;
    logic [CB_CNT_W-1:0]   c;
    logic [K_W-1:0]        k_prime;
    logic [K_W-1:0]        f;
    logic                  tb_crc24;
    logic                  cb_crc;
    logic [E_W-1:0]        e0;
    logic [E_W-1:0]        e1;
    logic [CB_CNT_W-1:0]   first_e1;
    logic [NCB_W-1:0]      ncb;
    logic [NCB_W-1:0]      k0;
    logic [NCB_W-1:0]      q0;
    logic [NCB_W-1:0]      fill_start;
    logic [NCB_W-1:0]      ncb_free;
    logic [NCB_W-1:0]      row_off0;
    logic [NCB_W-1:0]      row_off1;
    logic [COL_W-1:0]      hw_col;
    logic                  hw_old_valid;
    logic [COL_W-1:0]      hw_old;
    logic [COL_W-1:0]      hw_new;
    logic [ROW_W-1:0]      rows;
    logic                  harq_retx;
    logic                  harq_lost;
    logic [GROUP_W:0]      groups;
    logic [19:0]           cb_stride;
    logic [TP_SIZE_W-1:0]  tp_size;
    crc_matrix_t           crc_azc;
  } job_param_t;

  // ---------------------------------------------------------------------------
  // Slot read ports
  // ---------------------------------------------------------------------------

  // Fields keep their job_param_t names, in job_param_t order

  // layer demapper
  typedef struct packed {
    logic [NRE_W-1:0] n_re;
    logic [1:0]       layers_minus_1;
    logic             param_err;
    logic             no_record;
  } layer_demap_slot_t;

  // soft demapper
  typedef struct packed {
    logic [3:0]              qm;
    logic [SCR_OFFSET_W-1:0] scr_offset;
    logic [CLIP_W-1:0]       llr_clip;
  } soft_demap_slot_t;

  // transform deprecoder
  typedef struct packed {
    logic                 tp_en;
    logic [TP_SIZE_W-1:0] tp_size;
  } tp_slot_t;

  // descrambler
  typedef struct packed {
    logic [15:0]             rnti;
    logic [9:0]              n_id;
    logic [SCR_OFFSET_W-1:0] scr_offset;
    logic                    param_err;
    logic                    no_record;
  } descrambler_slot_t;

  // CB splitter
  typedef struct packed {
    logic [E_W-1:0]      e0;
    logic [E_W-1:0]      e1;
    logic [CB_CNT_W-1:0] first_e1;
  } cb_split_slot_t;

  // rate recovery
  typedef struct packed {
    logic                bg2;
    logic [3:0]          qm;
    logic [ZC_W-1:0]     zc;
    logic [K_W-1:0]      f;
    logic [CB_CNT_W-1:0] first_e1;
    logic [NCB_W-1:0]    q0;
    logic [NCB_W-1:0]    fill_start;
    logic [NCB_W-1:0]    ncb_free;
    logic [NCB_W-1:0]    row_off0;
    logic [NCB_W-1:0]    row_off1;
  } rr_slot_t;

  // HARQ prefetch
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] softbuf_addr;
    sb_fmt_t               sb_fmt;
    logic [SB_SHIFT_W-1:0] sb_shift;
    logic                  param_err;
    logic                  no_record;
    logic [CB_CNT_W-1:0]   c;
    logic                  hw_old_valid;
    logic [COL_W-1:0]      hw_old;
    logic                  harq_retx;
    logic                  harq_lost;
    logic [GROUP_W:0]      groups;
    logic [19:0]           cb_stride;
  } prefetch_slot_t;

  // HARQ write-back
  typedef struct packed {
    logic [ZC_W-1:0]       zc;
    logic [AXI_ADDR_W-1:0] softbuf_addr;
    sb_fmt_t               sb_fmt;
    logic [SB_SHIFT_W-1:0] sb_shift;
    logic [COL_W-1:0]      hw_new;
    logic [GROUP_W:0]      groups;
    logic [19:0]           cb_stride;
  } writeback_slot_t;

  // LDPC sequencer
  typedef struct packed {
    logic                bg2;
    logic                et_en;
    logic [ITER_W-1:0]   iter_max;
    logic [ZC_W-1:0]     zc;
    logic [OFFSET_W-1:0] ms_offset;
    logic [2:0]          i_ls;
    logic [K_W-1:0]      k_prime;
    logic [COL_W-1:0]    hw_new;
    logic [ROW_W-1:0]    rows;
  } ldpc_slot_t;

  // CB CRC check
  typedef struct packed {
    logic [ZC_W-1:0]     zc;
    logic [CB_CNT_W-1:0] c;
    logic [K_W-1:0]      k_prime;
    logic                tb_crc24;
    crc_matrix_t         crc_azc;
  } crc_slot_t;

  // desegmentation unpacker
  typedef struct packed {
    logic [ZC_W-1:0]     zc;
    logic [CB_CNT_W-1:0] c;
    logic [K_W-1:0]      k_prime;
  } unpack_slot_t;

  // desegmentation packer
  typedef struct packed {
    logic [TBS_W-1:0] tbs;
    logic             tb_crc24;
  } pack_slot_t;

  // output DMA intake
  typedef struct packed {
    logic                param_err;
    logic                no_record;
    logic [CB_CNT_W-1:0] c;
  } out_front_slot_t;

  // output DMA payload bursts
  typedef struct packed {
    logic [TBS_W-1:0]      tbs;
    logic [AXI_ADDR_W-1:0] out_addr;
    logic                  param_err;
    logic                  no_record;
    logic [CB_CNT_W-1:0]   c;
  } out_burst_slot_t;

  // output DMA records
  typedef struct packed {
    logic [15:0]           desc_index;
    logic [TBS_W-1:0]      tbs;
    logic [AXI_ADDR_W-1:0] record_addr;
    logic [31:0]           user_tag;
    logic                  no_record;
    logic [CB_CNT_W-1:0]   c;
  } out_record_slot_t;

  function automatic layer_demap_slot_t layer_demap_slot(job_param_t param);
    layer_demap_slot_t fields;
    fields.n_re           = param.n_re;
    fields.layers_minus_1 = param.layers_minus_1;
    fields.param_err      = param.param_err;
    fields.no_record      = param.no_record;
    return fields;
  endfunction

  function automatic soft_demap_slot_t soft_demap_slot(job_param_t param);
    soft_demap_slot_t fields;
    fields.qm         = param.qm;
    fields.scr_offset = param.scr_offset;
    fields.llr_clip   = param.llr_clip;
    return fields;
  endfunction

  function automatic tp_slot_t tp_slot(job_param_t param);
    tp_slot_t fields;
    fields.tp_en   = param.tp_en;
    fields.tp_size = param.tp_size;
    return fields;
  endfunction

  function automatic descrambler_slot_t descrambler_slot(job_param_t param);
    descrambler_slot_t fields;
    fields.rnti       = param.rnti;
    fields.n_id       = param.n_id;
    fields.scr_offset = param.scr_offset;
    fields.param_err  = param.param_err;
    fields.no_record  = param.no_record;
    return fields;
  endfunction

  function automatic cb_split_slot_t cb_split_slot(job_param_t param);
    cb_split_slot_t fields;
    fields.e0       = param.e0;
    fields.e1       = param.e1;
    fields.first_e1 = param.first_e1;
    return fields;
  endfunction

  function automatic rr_slot_t rr_slot(job_param_t param);
    rr_slot_t fields;
    fields.bg2        = param.bg2;
    fields.qm         = param.qm;
    fields.zc         = param.zc;
    fields.f          = param.f;
    fields.first_e1   = param.first_e1;
    fields.q0         = param.q0;
    fields.fill_start = param.fill_start;
    fields.ncb_free   = param.ncb_free;
    fields.row_off0   = param.row_off0;
    fields.row_off1   = param.row_off1;
    return fields;
  endfunction

  function automatic prefetch_slot_t prefetch_slot(job_param_t param);
    prefetch_slot_t fields;
    fields.softbuf_addr = param.softbuf_addr;
    fields.param_err    = param.param_err;
    fields.no_record    = param.no_record;
    fields.c            = param.c;
    fields.hw_old_valid = param.hw_old_valid;
    fields.hw_old       = param.hw_old;
    fields.harq_retx    = param.harq_retx;
    fields.harq_lost    = param.harq_lost;
    fields.groups       = param.groups;
    fields.cb_stride    = param.cb_stride;
    fields.sb_fmt       = param.sb_fmt;
    fields.sb_shift     = param.sb_shift;
    return fields;
  endfunction

  function automatic writeback_slot_t writeback_slot(job_param_t param);
    writeback_slot_t fields;
    fields.zc           = param.zc;
    fields.softbuf_addr = param.softbuf_addr;
    fields.hw_new       = param.hw_new;
    fields.groups       = param.groups;
    fields.cb_stride    = param.cb_stride;
    fields.sb_fmt       = param.sb_fmt;
    fields.sb_shift     = param.sb_shift;
    return fields;
  endfunction

  function automatic ldpc_slot_t ldpc_slot(job_param_t param);
    ldpc_slot_t fields;
    fields.bg2       = param.bg2;
    fields.et_en     = param.et_en;
    fields.iter_max  = param.iter_max;
    fields.zc        = param.zc;
    fields.ms_offset = param.ms_offset;
    fields.i_ls      = param.i_ls;
    fields.k_prime   = param.k_prime;
    fields.hw_new    = param.hw_new;
    fields.rows      = param.rows;
    return fields;
  endfunction

  function automatic crc_slot_t crc_slot(job_param_t param);
    crc_slot_t fields;
    fields.zc       = param.zc;
    fields.c        = param.c;
    fields.k_prime  = param.k_prime;
    fields.tb_crc24 = param.tb_crc24;
    fields.crc_azc  = param.crc_azc;
    return fields;
  endfunction

  function automatic unpack_slot_t unpack_slot(job_param_t param);
    unpack_slot_t fields;
    fields.zc      = param.zc;
    fields.c       = param.c;
    fields.k_prime = param.k_prime;
    return fields;
  endfunction

  function automatic pack_slot_t pack_slot(job_param_t param);
    pack_slot_t fields;
    fields.tbs      = param.tbs;
    fields.tb_crc24 = param.tb_crc24;
    return fields;
  endfunction

  function automatic out_front_slot_t out_front_slot(job_param_t param);
    out_front_slot_t fields;
    fields.param_err = param.param_err;
    fields.no_record = param.no_record;
    fields.c         = param.c;
    return fields;
  endfunction

  function automatic out_burst_slot_t out_burst_slot(job_param_t param);
    out_burst_slot_t fields;
    fields.tbs       = param.tbs;
    fields.out_addr  = param.out_addr;
    fields.param_err = param.param_err;
    fields.no_record = param.no_record;
    fields.c         = param.c;
    return fields;
  endfunction

  function automatic out_record_slot_t out_record_slot(job_param_t param);
    out_record_slot_t fields;
    fields.desc_index  = param.desc_index;
    fields.tbs         = param.tbs;
    fields.record_addr = param.record_addr;
    fields.user_tag    = param.user_tag;
    fields.no_record   = param.no_record;
    fields.c           = param.c;
    return fields;
  endfunction

  // ---------------------------------------------------------------------------
  // Stream beats between units
  // ---------------------------------------------------------------------------

  // layer demapper to soft demapper: one or two symbols in codeword order
  typedef struct packed {
    job_tag_t                           job;
    logic [1:0]                         count;
    logic [1:0][SAMPLE_W-1:0]           sample_i;
    logic [1:0][SAMPLE_W-1:0]           sample_q;
    logic [1:0][SCALE_W-1:0]            scale;
    logic                               pad;
    logic                               last;
  } sym_beat_t;

  // soft demapper to descrambler to CB splitter: LLRs in codeword order
  typedef struct packed {
    job_tag_t                           job;
    logic [1:0]                         symbols;
    logic [FE_CNT_W-1:0]                count;
    logic [FE_LLRS-1:0][LLR_W-1:0]      llr;
    logic                               last;
  } llr_beat_t;

  // CB splitter to rate recovery: LLR k of symbol s sits in lane s*Qm + k,
  // and k is its interleaver row
  typedef struct packed {
    job_tag_t                           job;
    logic [CB_W-1:0]                    cb;
    logic [1:0]                         symbols;
    logic [E_W-1:0]                     symbol_index;
    logic [FE_LLRS-1:0][LLR_W-1:0]      llr;
    logic                               first;
    logic                               last;
    logic                               skip;
  } cb_beat_t;

  // CB token between the buffer pool stages
  typedef struct packed {
    job_tag_t                           job;
    logic [CB_W-1:0]                    cb;
    logic [BUF_W-1:0]                   buffer;
    logic                               skip;
    logic                               last_cb;
  } cb_token_t;

  // dispatch order of CB tokens to the cores, popped by the unpacker
  typedef struct packed {
    logic [CORE_W-1:0]                  core;
    job_tag_t                           job;
    logic [CB_W-1:0]                    cb;
  } dec_order_t;

  // decoder readout column to CRC and desegmentation
  typedef struct packed {
    job_tag_t                           job;
    logic [CB_W-1:0]                    cb;
    logic [4:0]                         column;
    logic [P-1:0]                       bits;
    logic                               last;
  } dec_column_t;

  // decoder decision on the readout it sent last
  typedef struct packed {
    job_tag_t                           job;
    logic [CB_W-1:0]                    cb;
    logic                               skip;
    logic                               commit;
    logic [ITER_W-1:0]                  iterations;
    logic                               last_cb;
  } dec_done_t;

  // CRC and desegmentation to output DMA
  typedef struct packed {
    job_tag_t                           job;
    logic [63:0]                        data;
    logic [3:0]                         bytes;
    logic                               last;
  } payload_beat_t;

  typedef struct packed {
    job_tag_t                           job;
    logic [CB_W-1:0]                    cb;
    logic                               crc_ok;
    logic                               skipped;
    logic [ITER_W-1:0]                  iterations;
    logic                               last_cb;
    logic                               tb_crc_ok;
  } cb_status_t;

  // ---------------------------------------------------------------------------
  // Descriptor and UCI on PUSCH
  // ---------------------------------------------------------------------------

  localparam int DESC_WORDS  = 32;
  localparam int DESC_BYTES  = DESC_WORDS * 4;
  localparam int DESC_BEATS  = DESC_BYTES / AXI_STRB_W;
  localparam int UCI_WORD0   = 16;
  localparam int UCI_SYMBOLS = 14;
  localparam int SYMB_W      = 4;
  localparam int SYM_RE_W    = 12;
  localparam int UCI_Q_W     = 16;
  localparam int UCI_BYTES_W = 22;
  localparam int UCI_HOPS    = 2;

  // RE class; a punctured RE keeps the class that receives its zero LLRs
  typedef enum logic [1:0] {
    UCI_CLASS_SCH  = 2'd0,
    UCI_CLASS_ACK  = 2'd1,
    UCI_CLASS_CSI1 = 2'd2,
    UCI_CLASS_CSI2 = 2'd3
  } uci_class_t;

  typedef enum logic [1:0] {
    ACK_MODE_NONE     = 2'd0,
    ACK_MODE_RESERVED = 2'd1,
    ACK_MODE_FULL     = 2'd2
  } ack_mode_t;

  // small-payload kind, which sets the placeholders
  typedef enum logic [1:0] {
    UCI_KIND_NONE = 2'd0,
    UCI_KIND_ONE  = 2'd1,
    UCI_KIND_TWO  = 2'd2
  } uci_kind_t;

  // Step counts of one hop in REs per layer, and its symbol bounds
  typedef struct packed {
    logic [SYMB_W-1:0]  first;
    logic [SYMB_W-1:0]  stop;
    logic [SYMB_W-1:0]  l_ack;
    logic [SYMB_W-1:0]  l_csi;
    logic [UCI_Q_W-1:0] q_a;
    logic [UCI_Q_W-1:0] q_b;
    logic [UCI_Q_W-1:0] q_c;
    logic [UCI_Q_W-1:0] q_d;
  } uci_hop_t;

  // UCI store entry, written by job setup for every slot it fills
  typedef struct packed {
    // job fields the UCI units need
    logic                                 reject;
    logic [NRE_W-1:0]                     n_re;
    logic [NRE_W-1:0]                     n_re_sch;
    logic [1:0]                           layers_minus_1;
    logic [3:0]                           qm;
    // descriptor words 16 to 27
    logic                                 uci_en;
    logic                                 fh;
    logic [SYMB_W-1:0]                    n_symb;
    ack_mode_t                            ack_mode;
    uci_kind_t                            ack_kind;
    uci_kind_t                            csi1_kind;
    uci_kind_t                            csi2_kind;
    logic [AXI_ADDR_W-1:0]                uci_addr;
    logic [UCI_SYMBOLS-1:0][SYM_RE_W-1:0] sym_re;
    logic [UCI_SYMBOLS-1:0]               sym_dmrs;
    // derived at setup
    uci_hop_t [UCI_HOPS-1:0]              hop;
    logic [UCI_BYTES_W-1:0]               ack_bytes;
    logic [UCI_BYTES_W-1:0]               csi1_bytes;
    logic [UCI_BYTES_W-1:0]               csi2_bytes;
  } uci_param_t;

  // One tag per beat that leaves the layer demapper. A punctured beat's LLRs
  // go to HARQ-ACK with ACK's kind, and cls takes its zero LLRs. sch_last
  // marks the job's last beat towards the CB splitter, last its last beat.
  typedef struct packed {
    job_tag_t   job;
    uci_class_t cls;
    logic       punct;
    uci_kind_t  kind;
    logic [3:0] qm;
    logic       sch_last;
    logic       last;
  } uci_tag_t;

  // descrambler to UCI demultiplexer
  typedef struct packed {
    uci_tag_t  tag;
    llr_beat_t beat;
  } llr_tag_beat_t;

  // UCI demultiplexer to UCI writer. A punctured CSI part 2 beat has punct
  // set: its LLRs go to HARQ-ACK and as many zero LLRs to cls.
  typedef struct packed {
    job_tag_t                      job;
    uci_class_t                    cls;
    logic                          punct;
    logic [FE_CNT_W-1:0]           count;
    logic [FE_LLRS-1:0][LLR_W-1:0] llr;
  } uci_beat_t;

  // UCI writer to output DMA, one per job in job order
  typedef struct packed {
    job_tag_t job;
    logic     wr_err;
  } uci_done_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic logic [SLOT_W-1:0] tag_slot(job_tag_t tag);
    return tag[SLOT_W-1:0];
  endfunction

  function automatic job_tag_t tag_next(job_tag_t tag);
    return tag + 1'b1;
  endfunction

  // A tag is live when its slot is ready and the lap bits agree
  function automatic logic tag_live(job_tag_t tag, logic [JOB_SLOTS-1:0] ready,
                                    logic [JOB_SLOTS-1:0] lap);
    return ready[tag[SLOT_W-1:0]] && (lap[tag[SLOT_W-1:0]] == tag[SLOT_W]);
  endfunction

endpackage
