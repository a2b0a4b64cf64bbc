package shm_pkg;

  // size profile
`ifdef SHM_SIZE_FORMAL
  localparam int SK_SETS = 4;
  localparam int BL_SETS = 1;
  localparam int BM_BITS = 16;
  localparam int THRESHOLD_RESET = 6;
`elsif SHM_SIZE_LAYOUT
  localparam int SK_SETS = 2048;
  localparam int BL_SETS = 256;
  localparam int BM_BITS = 128;
  localparam int THRESHOLD_RESET = 50;
`else
  localparam int SK_SETS = 8192;
  localparam int BL_SETS = 1024;
  localparam int BM_BITS = 128;
  localparam int THRESHOLD_RESET = 50;
`endif

  // table geometry
  localparam int SK_WAYS = 2;
  localparam int BL_WAYS = 4;
  localparam int STAMP_BITS = 8;
  localparam int FP_BITS = 32;
  localparam int KEY_BITS = 64;
  localparam int MS_BITS = 32;
  localparam int SK_SET_W = $clog2(SK_SETS);
  localparam int BL_SET_W = (BL_SETS > 1) ? $clog2(BL_SETS) : 1;
  localparam int BM_IDX_W = $clog2(BM_BITS);
  localparam int CNT_W = $clog2(BM_BITS + 1);
  localparam int BL_WAY_W = $clog2(BL_WAYS);
  localparam int BL_ENTRIES = BL_SETS * BL_WAYS;
  localparam int BL_OCC_W = $clog2(BL_ENTRIES + 1);
  localparam int STAMP_AGE_LIMIT = 2 ** (STAMP_BITS - 1);

  // stream widths
  localparam int DESC_W = 352;
  localparam int VERDICT_W = 16;
  localparam int EVENT_W = 128;
  localparam int FIELD_W = 144;
  localparam int SALT_W = 64;
  localparam int ADMIT_BITS = 3;
  localparam int SK_ACTIVITY_W = 2;
  localparam int SK_ACTIVITY_MAX = 2 ** SK_ACTIVITY_W - 1;
  localparam int SK_CLAIM_BITS = 4;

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
  localparam int BSALT_GEN_W = 4;
  localparam int EVT_COUNT_W = $clog2(EFIFO_DEPTH + 1);
  localparam int EVT_LOST_W = $clog2(RECS_PER_ITEM + 1);

  // time base
  localparam int TIME_BITS = 64;
  localparam int EPOCH_BITS = 16;
  localparam longint unsigned NS_PER_MS = 64'd1_000_000;
  localparam longint unsigned STEP_LIMIT_NS = 64'd1_000_000;
  localparam int WINDOW_MS_MIN = 1;
  localparam int WINDOW_MS_MAX = 60_000;
  localparam int SCAN_INTERVAL_MIN = 4;
  localparam int SCAN_INTERVAL_MAX = 2048;

  // configuration fields
  localparam int WINDOW_MS_BITS = 16;
  localparam int THRESHOLD_BITS = 8;
  localparam int BLOCK_MS_BITS = 32;
  localparam int SCAN_INTERVAL_BITS = 12;
  localparam int CFG_BANKS = 2;
  localparam int WSALTS = 2;

  // protocols that carry ports
  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam logic [7:0] PROTO_UDP = 8'd17;
  localparam logic [7:0] PROTO_SCTP = 8'd132;
  localparam logic [7:0] PROTO_UDPLITE = 8'd136;

  // ipv4 key tags in the reserved ::/8 range
  localparam logic [15:0] KEY_TAG_V4_32 = 16'h0001;
  localparam logic [15:0] KEY_TAG_V4_24 = 16'h0002;

  // descriptor
  typedef struct packed {
    logic [31:0]  reserved;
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
    RSN_COUNTED     = 4'd0,
    RSN_UNTRACKED   = 4'd1,
    RSN_NOT_COUNTED = 4'd2,
    RSN_LISTED      = 4'd3,
    RSN_CROSSING    = 4'd4,
    RSN_REFUSED     = 4'd5,
    RSN_REPORTED    = 4'd6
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

  localparam logic [3:0] CAUSE_INS_CROSSING = 4'd0;
  localparam logic [3:0] CAUSE_INS_SOFTWARE = 4'd1;
  localparam logic [3:0] CAUSE_INS_RETRY = 4'd2;
  localparam logic [3:0] CAUSE_REL_EXPIRY = 4'd0;
  localparam logic [3:0] CAUSE_REL_REFRESH = 4'd1;
  localparam logic [3:0] CAUSE_REL_REPLACE = 4'd2;
  localparam logic [3:0] CAUSE_REL_DELETE = 4'd3;
  localparam logic [3:0] CAUSE_OVF_FULL = 4'd0;
  localparam logic [3:0] CAUSE_OVF_STALE = 4'd1;

  typedef struct packed {
    logic [31:0]         expiry;
    logic [KEY_BITS-1:0] key;
    logic [15:0]         set;
    logic [5:0]          reserved;
    logic [1:0]          way;
    logic [3:0]          cause;
    rec_kind_e           kind;
  } record_t;

  // table rows
  typedef logic [SK_ACTIVITY_W-1:0] sk_activity_t;

  typedef struct packed {
    logic                  valid;
    logic                  reported;
    sk_activity_t          activity;
    logic                  newest;
    logic [STAMP_BITS-1:0] stamp;
    logic [FP_BITS-1:0]    fp;
    logic [BM_BITS-1:0]    bitmap;
  } sk_slot_t;

  typedef sk_slot_t [SK_WAYS-1:0] sk_row_t;
  typedef logic [SK_WAYS-1:0][CNT_W-1:0] sk_counts_t;

  typedef struct packed {
    logic                     valid;
    logic [SK_CLAIM_BITS-1:0] tag;
  } sk_claim_t;

  // the claim sits above the ways, so the low bits of a set are its sk_row_t
  typedef struct packed {
    sk_claim_t claim;
    sk_row_t   ways;
  } sk_set_t;
  localparam int SK_ROW_W = $bits(sk_set_t);

  typedef struct packed {
    logic                valid;
    logic [KEY_BITS-1:0] key;
    logic [31:0]         expiry;
  } bl_entry_t;

  typedef bl_entry_t [BL_WAYS-1:0] bl_row_t;
  localparam int BL_ROW_W = $bits(bl_row_t);

  // configuration bank
  typedef enum logic [1:0] {
    FIELD_ADDR = 2'd0,
    FIELD_PORT = 2'd1,
    FIELD_PAIR = 2'd2
  } field_mode_e;

  typedef struct packed {
    logic                          v4_prefix24;
    logic                          v6_fold128;
    field_mode_e                   field;
    action_e                       action;
    logic [WINDOW_MS_BITS-1:0]     window_ms;
    logic [THRESHOLD_BITS-1:0]     threshold;
    logic [BLOCK_MS_BITS-1:0]      block_ms;
    logic [SCAN_INTERVAL_BITS-1:0] scan_interval;
  } cfg_bank_t;

  // pipeline items
  typedef enum logic [1:0] {
    ITEM_HDR  = 2'd0,
    ITEM_INIT = 2'd1,
    ITEM_SCAN = 2'd2,
    ITEM_SW   = 2'd3
  } item_kind_e;

  typedef enum logic [2:0] {
    OP_NONE      = 3'd0,
    OP_BL_INSERT = 3'd1,
    OP_BL_DELETE = 3'd2,
    OP_BL_READ   = 3'd3,
    OP_SK_INSERT = 3'd4,
    OP_SK_DELETE = 3'd5,
    OP_SK_READ   = 3'd6
  } sw_op_e;

  typedef enum logic [2:0] {
    RES_OK        = 3'd0,
    RES_NOT_FOUND = 3'd1,
    RES_EXISTS    = 3'd2,
    RES_FULL      = 3'd3,
    RES_STALE     = 3'd4
  } sw_result_e;

  typedef struct packed {
    sw_op_e              op;
    logic [KEY_BITS-1:0] key;
    logic [31:0]         arg;
    logic [BM_BITS-1:0]  bitmap;
  } sw_cmd_t;

  typedef struct packed {
    sw_result_e            result;
    logic [1:0]            way;
    logic [31:0]           expiry;
    logic [15:0]           set;
    logic [CNT_W-1:0]      count;
    logic                  reported;
    logic [STAMP_BITS-1:0] stamp;
    logic [BM_BITS-1:0]    bitmap;
  } sw_resp_t;

  // register block
  localparam int CFG_ADDR_W = 12;
  localparam int CFG_DATA_W = 32;
  localparam int CFG_STRB_W = CFG_DATA_W / 8;
  localparam int AXI_PROT_W = 3;
  localparam int AXI_RESP_W = 2;
  localparam int OP_BITMAP_WORDS = 4;
  localparam int OP_WORD_W = $clog2(OP_BITMAP_WORDS);
  localparam int STICKY_W = 3;
  localparam int STICKY_EVT_LOST = 0;
  localparam int STICKY_OVERDUE = 1;
  localparam int STICKY_TIME_STEP = 2;

  typedef enum logic [4:0] {
    TARGET_NONE,
    TARGET_STICKY,
    TARGET_CTRL,
    TARGET_MODE,
    TARGET_WINDOW_MS,
    TARGET_THRESHOLD,
    TARGET_BLOCK_MS,
    TARGET_SCAN_INTERVAL,
    TARGET_WSALT_LO,
    TARGET_WSALT_HI,
    TARGET_BSALT_LO,
    TARGET_BSALT_HI,
    TARGET_OP_KEY_LO,
    TARGET_OP_KEY_HI,
    TARGET_OP_ARG,
    TARGET_OP_CMD,
    TARGET_OP_BITMAP
  } write_target_e;

  typedef enum logic [3:0] {
    COUNTER_HEADERS,
    COUNTER_PASS,
    COUNTER_MARK,
    COUNTER_DROP,
    COUNTER_MIRROR,
    COUNTER_INSERT,
    COUNTER_RELEASE,
    COUNTER_OVERFLOW,
    COUNTER_EVT_LOSS,
    COUNTER_SCAN_WAIT,
    COUNTER_TIME_STEP
  } counter_e;

  localparam int COUNTERS = int'(COUNTER_TIME_STEP) + 1;

  // register state as the read decode sees it
  typedef struct packed {
    logic                                       init_done;
    logic                                       commit_pending;
    logic                                       wsalt_pending;
    logic                                       op_busy;
    logic                                       op_done;
    logic                                       bank;
    logic [STICKY_W-1:0]                        sticky;
    cfg_bank_t                                  shadow;
    cfg_bank_t                                  active;
    logic [SALT_W-1:0]                          wsalt;
    logic [SALT_W-1:0]                          bsalt;
    logic [BSALT_GEN_W-1:0]                     bsalt_gen;
    logic [KEY_BITS-1:0]                        op_key;
    logic [CFG_DATA_W-1:0]                      op_arg;
    sw_op_e                                     op;
    logic [OP_BITMAP_WORDS-1:0][CFG_DATA_W-1:0] op_bitmap;
    sw_resp_t                                   op_res;
    logic [COUNTERS-1:0][CFG_DATA_W-1:0]        counter;
    logic [BL_OCC_W-1:0]                        bl_occupancy;
    logic [MS_BITS-1:0]                         ms;
    logic [EPOCH_BITS-1:0]                      epoch;
  } cfg_view_t;

  // context sampled at S0 and carried by every item
  typedef struct packed {
    item_kind_e             kind;
    logic [MS_BITS-1:0]     ms;
    logic [STAMP_BITS-1:0]  epoch;
    logic                   bank;
    logic                   wsalt_sel;
    logic [BSALT_GEN_W-1:0] bsalt_gen;
    logic [SK_SET_W-1:0]    sweep_pos;
    logic                   cur_pass_old;
    logic                   prev_pass_old;
    logic                   scan_bl;
    logic                   scan_sk;
    logic [BL_SET_W-1:0]    maint_bl_set;
    logic [SK_SET_W-1:0]    maint_sk_set;
    logic [SEQ_W-1:0]       seq;
  } item_ctx_t;

  // hash results at S2
  typedef struct packed {
    logic [SK_SET_W-1:0] sk_set;
    logic [FP_BITS-1:0]  fp;
    logic [BM_IDX_W-1:0] bit_index;
    logic                admit;
    logic [BL_SET_W-1:0] bl_set;
    logic [BL_SET_W-1:0] bl_other_set;
  } hash_t;

  // item as carried by the pipeline registers of shm_top
  typedef struct packed {
    logic                valid;
    item_ctx_t           ctx;
    logic [KEY_BITS-1:0] key;
    logic [KEY_BITS-1:0] other_key;
    logic                counted;
    hash_t               hash;
    logic                sk_read;
  } item_t;

  // sketch outcome at S8
  typedef enum logic [2:0] {
    SK_SKIPPED   = 3'd0,
    SK_COUNTED   = 3'd1,
    SK_UNTRACKED = 3'd2,
    SK_CROSSING  = 3'd3,
    SK_REPORTED  = 3'd4
  } sk_outcome_e;

  // helpers
  function automatic logic expiry_live(logic [31:0] expiry, logic [MS_BITS-1:0] now);
    logic [31:0] diff;
    diff = expiry - now;
    return !diff[31] && (diff != 32'd0);
  endfunction

  function automatic logic proto_has_ports(logic [7:0] proto);
    return (proto == PROTO_TCP) || (proto == PROTO_UDP) || (proto == PROTO_SCTP) ||
      (proto == PROTO_UDPLITE);
  endfunction

endpackage
