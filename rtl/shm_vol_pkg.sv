package shm_vol_pkg;

  // size profile
`ifdef SHM_VOL_SIZE_FORMAL
  localparam int CMS_DEPTH = 4;
  localparam int COUNT_W = 16;
  localparam int POL_SETS = 2;
  localparam int PROFILES = 2;
  localparam int THRESHOLD_RESET = 24;
`elsif SHM_VOL_SIZE_LAYOUT
  localparam int CMS_DEPTH = 1024;
  localparam int COUNT_W = 32;
  localparam int POL_SETS = 64;
  localparam int PROFILES = 8;
  localparam int THRESHOLD_RESET = 1000;
`else
  localparam int CMS_DEPTH = 4096;
  localparam int COUNT_W = 32;
  localparam int POL_SETS = 256;
  localparam int PROFILES = 8;
  localparam int THRESHOLD_RESET = 1000;
`endif

  // table geometry
  localparam int CMS_ROWS = 4;
  localparam int POL_WAYS = 4;
  localparam int STAMP_BITS = 7;
  localparam int STAMP_AGE_LIMIT = 2 ** (STAMP_BITS - 1);
  localparam int PASS_AGE_MAX = 2 ** STAMP_BITS - 1;
  localparam int CMS_IDX_W = $clog2(CMS_DEPTH);
  localparam int POL_SET_W = (POL_SETS > 1) ? $clog2(POL_SETS) : 1;
  localparam int POL_WAY_W = $clog2(POL_WAYS);
  localparam int POL_ENTRIES = POL_SETS * POL_WAYS;
  localparam int POL_OCC_W = $clog2(POL_ENTRIES + 1);
  localparam int PROFILE_W = 3;
  localparam int PROFILE_SEL_W = (PROFILES > 1) ? $clog2(PROFILES) : 1;

  // key
  localparam int PREFIX_W = 64;
  localparam int TAG_W = 8;
  localparam int KEY_W = PREFIX_W + TAG_W;
  localparam int V4_LEN_W = 6;
  localparam int V6_LEN_W = 7;
  localparam int V4_LEN_MAX = 32;
  localparam int V6_LEN_MAX = 64;

  // stream widths
  localparam int DESC_W = 352;
  localparam int VERDICT_W = 16;
  localparam int EVENT_W = 128;
  localparam int SALT_W = 64;
  localparam int LEN_W = 16;
  localparam int INCR_W = 16;

  // pipeline
  localparam int PIPE_LAST = 11;
  localparam int VERDICT_LATENCY = 11;
  localparam int SEQ_W = 10;

  // queues and maintenance
  localparam int VFIFO_DEPTH = 16;
  localparam int EFIFO_DEPTH = 64;
  localparam int EFIFO_MAINT_LIMIT = 32;
  localparam int RECS_PER_ITEM = 4;
  localparam int SCAN_GAP = 4;
  localparam int SCAN_PENDING_MAX = 15;
  localparam int PSALT_GEN_W = 4;
  localparam int EVT_COUNT_W = $clog2(EFIFO_DEPTH + 1);
  localparam int EVT_LOST_W = $clog2(RECS_PER_ITEM + 1);

  // time base
  localparam int TIME_BITS = 64;
  localparam int MS_BITS = 32;
  localparam int EPOCH_BITS = 16;
  localparam longint unsigned NS_PER_MS = 64'd1_000_000;
  localparam longint unsigned STEP_LIMIT_NS = 64'd1_000_000;
  localparam longint unsigned CLOCK_STEP_NS = 64'd3;
  localparam int WINDOW_MS_MIN = 1;
  localparam int WINDOW_MS_MAX = 1000;
  localparam int SCAN_INTERVAL_MIN = 4;
  localparam int SCAN_INTERVAL_MAX = 2048;

  // bucket arithmetic
  // tat and limits are in 1/256 ns on the monotonic clock, so they never wrap
  localparam int TAT_FRAC = 8;
  localparam int TAT_W = TIME_BITS + TAT_FRAC;
  localparam int RATE_MANT_W = 12;
  localparam int RATE_EXP_W = 5;
  localparam int RATE_FRAC = 16;
  localparam int TOLERANCE_W = 32;
  localparam int COST_W = LEN_W + RATE_MANT_W + 2 ** RATE_EXP_W - 1 - (RATE_FRAC - TAT_FRAC);

  // configuration fields
  localparam int WINDOW_MS_BITS = 10;
  localparam int THRESHOLD_BITS = 32;
  localparam int HOLD_MS_BITS = 32;
  localparam int SCAN_INTERVAL_BITS = 12;
  localparam int CFG_BANKS = 2;
  localparam int WSALTS = 2;

  // descriptor
  typedef struct packed {
    logic [15:0]  reserved;
    logic [15:0]  frame_len;
    logic [15:0]  ingress_port;
    logic [7:0]   protocol;
    logic [15:0]  dst_port;
    logic [15:0]  src_port;
    logic [7:1]   flags_reserved;
    logic         ipv4;
    logic [127:0] dst_addr;
    logic [127:0] src_addr;
  } desc_t;

  // verdict
  typedef enum logic [1:0] {
    ACT_PASS   = 2'd0,
    ACT_MARK   = 2'd1,
    ACT_DROP   = 2'd2,
    ACT_MIRROR = 2'd3
  } action_e;

  typedef enum logic [3:0] {
    RSN_NOT_LISTED = 4'd0,
    RSN_CONFORM    = 4'd1,
    RSN_EXCEED     = 4'd2,
    RSN_DETECTED   = 4'd3,
    RSN_REFUSED    = 4'd4
  } reason_e;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    reason_e          reason;
    action_e          action;
  } verdict_t;

  // event record
  typedef enum logic [3:0] {
    REC_NONE     = 4'd0,
    REC_INSERT   = 4'd1,
    REC_RELEASE  = 4'd2,
    REC_OVERFLOW = 4'd3
  } rec_kind_e;

  localparam logic [3:0] CAUSE_INS_DETECTED = 4'd0;
  localparam logic [3:0] CAUSE_INS_SOFTWARE = 4'd1;
  localparam logic [3:0] CAUSE_REL_EXPIRY = 4'd0;
  localparam logic [3:0] CAUSE_REL_REUSE = 4'd1;
  localparam logic [3:0] CAUSE_REL_REPLACE = 4'd2;
  localparam logic [3:0] CAUSE_REL_DELETE = 4'd3;
  localparam logic [3:0] CAUSE_OVF_FULL = 4'd0;
  localparam logic [3:0] CAUSE_OVF_STALE = 4'd1;

  // value is the estimate (insert, overflow) or the removed entry's expiry (release)
  typedef struct packed {
    logic [31:0]          value;
    logic [KEY_W-1:0]     key;
    logic [7:0]           set;
    logic [1:0]           reserved;
    logic                 is_static;
    logic [PROFILE_W-1:0] profile;
    logic [1:0]           way;
    logic [3:0]           cause;
    rec_kind_e            kind;
  } record_t;

  // count-min cell
  typedef struct packed {
    logic [STAMP_BITS-1:0] stamp;
    logic [COUNT_W-1:0]    count;
  } cms_cell_t;

  localparam int CMS_CELL_W = $bits(cms_cell_t);

  typedef logic [CMS_ROWS-1:0][COUNT_W-1:0] cms_counts_t;

  // policer row
  typedef struct packed {
    logic                 valid;
    logic                 is_static;
    logic [KEY_W-1:0]     key;
    logic [PROFILE_W-1:0] profile;
    logic [MS_BITS-1:0]   expiry;
    logic [TAT_W-1:0]     tat;
  } pol_entry_t;

  // window of the last overflow record of the set
  typedef struct packed {
    logic                  valid;
    logic [STAMP_BITS-1:0] stamp;
  } pol_ovf_t;

  typedef struct packed {
    pol_ovf_t                  ovf;
    pol_entry_t [POL_WAYS-1:0] way;
  } pol_row_t;

  localparam int POL_ROW_W = $bits(pol_row_t);

  // profile and configuration bank
  typedef struct packed {
    action_e                action;
    logic [RATE_EXP_W-1:0]  rate_exp;
    logic [RATE_MANT_W-1:0] rate_mant;
    logic [TOLERANCE_W-1:0] tolerance_ns;
  } profile_t;

  typedef profile_t [PROFILES-1:0] profiles_t;

  typedef struct packed {
    logic                          direction;
    logic                          metric;
    logic [V4_LEN_W-1:0]           v4_len;
    logic [V6_LEN_W-1:0]           v6_len;
    logic [WINDOW_MS_BITS-1:0]     window_ms;
    logic [THRESHOLD_BITS-1:0]     threshold;
    logic [HOLD_MS_BITS-1:0]       hold_ms;
    logic [SCAN_INTERVAL_BITS-1:0] scan_interval;
    logic [PROFILE_W-1:0]          detect_profile;
    profiles_t                     profile;
  } cfg_bank_t;

  // bucket figures of one profile for the item at S8
  typedef struct packed {
    logic              fits;
    logic [COST_W-1:0] cost;
    logic [TAT_W-1:0]  limit;
    logic [TAT_W-1:0]  now_plus_cost;
  } cost_t;

  typedef cost_t [PROFILES-1:0] costs_t;

  // pipeline items
  typedef enum logic [1:0] {
    ITEM_HDR  = 2'd0,
    ITEM_INIT = 2'd1,
    ITEM_SCAN = 2'd2,
    ITEM_SW   = 2'd3
  } item_kind_e;

  typedef enum logic [2:0] {
    OP_NONE       = 3'd0,
    OP_POL_INSERT = 3'd1,
    OP_POL_DELETE = 3'd2,
    OP_POL_READ   = 3'd3,
    OP_CMS_READ   = 3'd4
  } sw_op_e;

  typedef enum logic [2:0] {
    RES_OK        = 3'd0,
    RES_NOT_FOUND = 3'd1,
    RES_UPDATED   = 3'd2,
    RES_FULL      = 3'd3,
    RES_STALE     = 3'd4
  } sw_result_e;

  // hold_ms of zero takes the hold time of the item's bank
  typedef struct packed {
    sw_op_e                  op;
    logic [KEY_W-1:0]        key;
    logic [HOLD_MS_BITS-1:0] hold_ms;
    logic [PROFILE_W-1:0]    profile;
    logic                    is_static;
  } sw_cmd_t;

  typedef struct packed {
    sw_result_e           result;
    logic [1:0]           way;
    logic [7:0]           set;
    logic                 valid;
    logic                 is_static;
    logic [PROFILE_W-1:0] profile;
    logic [MS_BITS-1:0]   expiry;
    logic [TAT_W-1:0]     tat;
  } pol_resp_t;

  typedef struct packed {
    cms_counts_t        count;
    logic [COUNT_W-1:0] estimate;
  } cms_resp_t;

  // context sampled at S0 and carried by every item
  typedef struct packed {
    item_kind_e             kind;
    logic [MS_BITS-1:0]     ms;
    logic [TIME_BITS-1:0]   now;
    logic [STAMP_BITS-1:0]  epoch;
    logic                   bank;
    logic                   wsalt_sel;
    logic [PSALT_GEN_W-1:0] psalt_gen;
    logic [CMS_IDX_W-1:0]   sweep_pos;
    logic                   cur_pass_old;
    logic                   prev_pass_old;
    logic                   scan_pol;
    logic [CMS_IDX_W-1:0]   maint_index;
    logic [POL_SET_W-1:0]   maint_set;
    logic [SEQ_W-1:0]       seq;
  } item_ctx_t;

  // hash results at S2
  typedef struct packed {
    logic [CMS_ROWS-1:0][CMS_IDX_W-1:0] row_index;
    logic [POL_SET_W-1:0]               pol_set;
  } hash_t;

  // item as carried by the pipeline registers of shm_vol_top
  typedef struct packed {
    logic              valid;
    item_ctx_t         ctx;
    logic [KEY_W-1:0]  key;
    logic [INCR_W-1:0] incr;
    logic [LEN_W-1:0]  len;
    hash_t             hash;
    logic              cms_read;
  } item_t;

  // policer outcome of a header at S8
  typedef enum logic [2:0] {
    POL_NONE       = 3'd0,
    POL_NOT_LISTED = 3'd1,
    POL_CONFORM    = 3'd2,
    POL_EXCEED     = 3'd3,
    POL_DETECTED   = 3'd4,
    POL_REFUSED    = 3'd5
  } pol_outcome_e;

  // register block
  localparam int CFG_ADDR_W = 12;
  localparam int CFG_DATA_W = 32;
  localparam int CFG_STRB_W = CFG_DATA_W / 8;
  localparam int AXI_PROT_W = 3;
  localparam int AXI_RESP_W = 2;
  localparam int STICKY_W = 3;
  localparam int STICKY_EVT_LOST = 0;
  localparam int STICKY_OVERDUE = 1;
  localparam int STICKY_TIME_STEP = 2;

  // helpers
  function automatic logic expiry_live(logic [MS_BITS-1:0] expiry, logic [MS_BITS-1:0] now);
    logic [MS_BITS-1:0] diff;
    diff = expiry - now;
    return !diff[MS_BITS-1] && (diff != '0);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // only the valid, static and expiry fields decide
  function automatic logic entry_live(pol_entry_t entry, logic [MS_BITS-1:0] now);
    return entry.valid && (entry.is_static || expiry_live(entry.expiry, now));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
