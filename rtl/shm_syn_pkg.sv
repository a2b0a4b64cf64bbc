package shm_syn_pkg;

  // size profile
`ifdef SHM_SYN_SIZE_FORMAL
  localparam int SETS = 1;
  localparam int WAYS = 2;
  localparam int FP_W = 16;
  localparam int COUNT_W = 16;
`elsif SHM_SYN_SIZE_LAYOUT
  localparam int SETS = 256;
  localparam int WAYS = 4;
  localparam int FP_W = 54;
  localparam int COUNT_W = 32;
`else
  localparam int SETS = 1024;
  localparam int WAYS = 4;
  localparam int FP_W = 54;
  localparam int COUNT_W = 32;
`endif

  // flow table geometry
  localparam int SUBTABLES = 4;
  localparam int SUB_W = 2;
  localparam int SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam int SET_BITS = (SETS > 1) ? $clog2(SETS) : 0;
  localparam int WAY_W = $clog2(WAYS);
  localparam int ENTRIES = SUBTABLES * SETS * WAYS;
  localparam int OCC_W = $clog2(ENTRIES + 1);
  localparam int SCAN_OPS = SUBTABLES * SETS;
  localparam int SCAN_POS_W = $clog2(SCAN_OPS);

  // stream widths
  localparam int DESC_W = 448;
  localparam int VERDICT_W = 96;
  localparam int EVENT_W = 512;
  localparam int ADDR_W = 128;
  localparam int PORT_W = 16;
  localparam int TUPLE_W = 2 * ADDR_W + 2 * PORT_W;
  localparam int HASH_W = 64;
  localparam int KEY_W = 128;
  localparam int MAC_BITS = 23;

  // services and settings
  localparam int SERVICES = 16;
  localparam int SVC_W = 4;
  localparam int CLASS_PORTS = 256;
  localparam int MSS_ENTRIES = 8;
  localparam int MSS_IDX_W = 3;
  localparam int WSCALE_W = 4;
  localparam logic [WSCALE_W-1:0] WSCALE_MAX = 4'd14;
  localparam logic [WSCALE_W-1:0] WSCALE_NONE = 4'd15;
  localparam int SLOT_SEC_MIN = 1;
  localparam int SLOT_SEC_MAX = 64;
  localparam int SLOT_SEC_W = 7;
  localparam int SCAN_INTERVAL_MIN = 4;
  localparam int SCAN_INTERVAL_MAX = 2048;
  localparam int SCAN_INTERVAL_W = 12;
  localparam int TIMEOUT_W = 31;
  localparam int CFG_BANKS = 2;

  // time base
  localparam int TIME_BITS = 64;
  localparam int MS_BITS = 32;
  localparam int SLOT_BITS = 32;
  localparam longint unsigned NS_PER_MS = 64'd1_000_000;
  localparam longint unsigned STEP_LIMIT_NS = 64'd1_000_000;

  // pipeline
  // an item accepted or injected in cycle t is at stage Sk in cycle t + k
  localparam int STAGE_CLASS = 1;
  localparam int STAGE_ROUND0 = 3;
  localparam int SHARED_ROUNDS = 8;
  localparam int FLOW_ROUNDS = 14;
  localparam int MAC_ROUNDS = 16;
  localparam int FLOW_WORDS = 5;
  localparam int MAC_WORDS = 6;
  localparam int STAGE_FLOW_HASH = STAGE_ROUND0 + FLOW_ROUNDS;
  localparam int STAGE_MAC = STAGE_ROUND0 + MAC_ROUNDS;
  localparam int STAGE_READ = STAGE_FLOW_HASH;
  localparam int STAGE_COMMIT = 20;
  localparam int STAGE_WRITE = STAGE_COMMIT + 1;
  localparam int VERDICT_LATENCY = 23;
  localparam int INFLIGHT_MAX = VERDICT_LATENCY + 1;
  localparam int VFIFO_DEPTH = 32;
  localparam int SIDE_DEPTH = 32;
  localparam int SIDE_W = $clog2(SIDE_DEPTH);
  localparam int SEQ_W = 16;

  // queues and maintenance
  localparam int EFIFO_DEPTH = 64;
  localparam int RECS_PER_ITEM = 4;
  localparam int HDR_RECS = 2;
  localparam int SW_RECS = 2;
  localparam int SCAN_RECS = 4;
  localparam int SCAN_GAP = 4;
  localparam int SCAN_PENDING_MAX = 15;
  localparam int EVT_COUNT_W = $clog2(EFIFO_DEPTH + 1);
  localparam int EVT_LOST_W = $clog2(RECS_PER_ITEM + 1);

  // descriptor
  typedef struct packed {
    logic                sack_ok;
    logic                wscale_present;
    logic                mss_present;
    logic                tcp_present;
    logic [WSCALE_W-1:0] wscale;
    logic [15:0]         mss;
    logic [7:0]          flags;
    logic [31:0]         ack;
    logic [31:0]         seq;
    logic [15:0]         reserved;
    logic [15:0]         frame_len;
    logic [15:0]         ingress_port;
    logic [7:0]          protocol;
    logic [PORT_W-1:0]   dst_port;
    logic [PORT_W-1:0]   src_port;
    logic [7:1]          flags_reserved;
    logic                ipv4;
    logic [ADDR_W-1:0]   dst_addr;
    logic [ADDR_W-1:0]   src_addr;
  } desc_t;

  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam int FLAG_FIN = 0;
  localparam int FLAG_SYN = 1;
  localparam int FLAG_RST = 2;
  localparam int FLAG_ACK = 4;

  // header rows of the state table
  typedef enum logic [2:0] {
    ROW_IN_SYN     = 3'd0,
    ROW_IN_ACK     = 3'd1,
    ROW_IN_RST     = 3'd2,
    ROW_IN_OTHER   = 3'd3,
    ROW_OUT_SYNACK = 3'd4,
    ROW_OUT_RST    = 3'd5,
    ROW_OUT_OTHER  = 3'd6,
    ROW_NONE       = 3'd7
  } row_e;

  // columns of the state table, as the header found its flow
  typedef enum logic [2:0] {
    COL_NO_ENTRY = 3'd0,
    COL_OPENING  = 3'd1,
    COL_OPEN     = 3'd2,
    COL_PASSTHRU = 3'd3,
    COL_CLOSING  = 3'd4,
    COL_NONE     = 3'd7
  } column_e;

  typedef enum logic [1:0] {
    MODE_BYPASS  = 2'd0,
    MODE_LEARN   = 2'd1,
    MODE_PROTECT = 2'd2
  } mode_e;

  // verdict
  typedef enum logic [2:0] {
    ACT_PASS      = 3'd0,
    ACT_DROP      = 3'd1,
    ACT_SYNACK    = 3'd2,
    ACT_OPEN      = 3'd3,
    ACT_ESTABLISH = 3'd4,
    ACT_FORWARD   = 3'd5,
    ACT_RESET     = 3'd6
  } action_e;

  typedef enum logic [4:0] {
    RSN_UNPROTECTED     = 5'd0,
    RSN_SPOOFED         = 5'd1,
    RSN_UNTRACKED       = 5'd2,
    RSN_COOKIE_SENT     = 5'd3,
    RSN_COOKIE_VALID    = 5'd4,
    RSN_TABLE_FULL      = 5'd5,
    RSN_BAD_COOKIE      = 5'd6,
    RSN_GRACE_PASS      = 5'd7,
    RSN_NO_FLOW         = 5'd8,
    RSN_INVALID         = 5'd9,
    RSN_OPENING         = 5'd10,
    RSN_OPEN_AGAIN      = 5'd11,
    RSN_SYN_OPENING     = 5'd12,
    RSN_CLIENT_RESET    = 5'd13,
    RSN_ESTABLISHED     = 5'd14,
    RSN_ESTABLISH_AGAIN = 5'd15,
    RSN_SERVER_RESET    = 5'd16,
    RSN_LEARNED         = 5'd17,
    RSN_LEARN_FULL      = 5'd18,
    RSN_TRACKED         = 5'd19,
    RSN_SYN_TRACKED     = 5'd20,
    RSN_REUSED          = 5'd21,
    RSN_SYN_CLOSING     = 5'd22
  } reason_e;

  typedef struct packed {
    logic [SEQ_W-1:0]    seq;
    logic [5:0]          reserved_hi;
    logic [SVC_W-1:0]    service;
    column_e             column;
    row_e                row;
    reason_e             reason;
    action_e             action;
    logic [1:0]          reserved_lo;
    logic                outbound;
    logic                sack_ok;
    logic [WSCALE_W-1:0] wscale;
    logic [15:0]         mss;
    logic [31:0]         value;
  } verdict_t;

  // cookie
  typedef struct packed {
    logic                 parity;
    logic [MSS_IDX_W-1:0] mss_idx;
    logic [WSCALE_W-1:0]  wscale;
    logic                 sack_ok;
    logic [MAC_BITS-1:0]  mac;
  } cookie_t;

  // option byte of the mac message, cookie bits 30:23
  typedef struct packed {
    logic [MSS_IDX_W-1:0] mss_idx;
    logic [WSCALE_W-1:0]  wscale;
    logic                 sack_ok;
  } options_t;

  // normalized flow tuple, client side first
  typedef struct packed {
    logic [ADDR_W-1:0] server_addr;
    logic [ADDR_W-1:0] client_addr;
    logic [PORT_W-1:0] server_port;
    logic [PORT_W-1:0] client_port;
  } tuple_t;

  // flow entry
  typedef enum logic [1:0] {
    PHASE_OPENING = 2'd0,
    PHASE_OPEN    = 2'd1,
    PHASE_CLOSING = 2'd2
  } phase_e;

  typedef struct packed {
    logic               valid;
    logic               learned;
    phase_e             phase;
    logic               fin_in;
    logic               fin_out;
    logic [FP_W-1:0]    fp;
    logic [31:0]        value;
    logic [MS_BITS-1:0] expiry;
  } flow_entry_t;

  typedef flow_entry_t [WAYS-1:0] flow_row_t;

  localparam int ROW_W = $bits(flow_row_t);

  // event record
  typedef enum logic [3:0] {
    REC_NONE     = 4'd0,
    REC_INSERT   = 4'd1,
    REC_RELEASE  = 4'd2,
    REC_OVERFLOW = 4'd3
  } rec_kind_e;

  localparam logic [3:0] CAUSE_INS_COOKIE = 4'd0;
  localparam logic [3:0] CAUSE_INS_LEARNED = 4'd1;
  localparam logic [3:0] CAUSE_INS_SOFTWARE = 4'd2;
  localparam logic [3:0] CAUSE_REL_IDLE = 4'd0;
  localparam logic [3:0] CAUSE_REL_HANDSHAKE = 4'd1;
  localparam logic [3:0] CAUSE_REL_CLOSED = 4'd2;
  localparam logic [3:0] CAUSE_REL_CLIENT_RESET = 4'd3;
  localparam logic [3:0] CAUSE_REL_SERVER_RESET = 4'd4;
  localparam logic [3:0] CAUSE_REL_REUSE = 4'd5;
  localparam logic [3:0] CAUSE_REL_REPLACE = 4'd6;
  localparam logic [3:0] CAUSE_REL_SOFTWARE = 4'd7;
  localparam logic [3:0] CAUSE_REL_CLEAR = 4'd8;
  localparam int REL_CAUSES = 9;
  localparam logic [3:0] CAUSE_OVF_FULL = 4'd0;

  // state byte of a record
  typedef struct packed {
    logic   reserved;
    logic   ipv4;
    logic   learned;
    logic   fin_out;
    logic   fin_in;
    logic   valid;
    phase_e phase;
  } rec_state_t;

  // the tuple of an insert or overflow record fills bits 511:224, and a release leaves it zero
  typedef struct packed {
    tuple_t             tuple;
    logic [MS_BITS-1:0] expiry;
    logic [31:0]        value;
    logic [63:0]        fp;
    logic [MS_BITS-1:0] ms;
    logic [23:0]        reserved;
    rec_state_t         state;
    logic [15:0]        set;
    logic [3:0]         way;
    logic [3:0]         subtable;
    logic [3:0]         cause;
    rec_kind_e          kind;
  } record_t;

  // service table entry and configuration bank
  typedef struct packed {
    logic                enable;
    mode_e               mode;
    logic                ipv4;
    logic [7:0]          prefix_len;
    logic [ADDR_W-1:0]   prefix;
    logic [PORT_W-1:0]   port_lo;
    logic [PORT_W-1:0]   port_hi;
    logic [15:0]         mss;
    logic [WSCALE_W-1:0] wscale;
  } service_t;

  typedef service_t [SERVICES-1:0] services_t;

  typedef struct packed {
    services_t                    service;
    logic [CLASS_PORTS-1:0]       port_inside;
    logic [MSS_ENTRIES-1:0][15:0] mss_table;
    logic [TIMEOUT_W-1:0]         handshake_ms;
    logic [TIMEOUT_W-1:0]         idle_ms;
    logic [TIMEOUT_W-1:0]         close_ms;
    logic [SCAN_INTERVAL_W-1:0]   scan_interval;
  } cfg_bank_t;

  // settings after reset
  localparam service_t SERVICE_RESET = '{
      enable: 1'b0,
      mode: MODE_BYPASS,
      ipv4: 1'b0,
      prefix_len: 8'd0,
      prefix: '0,
      port_lo: '0,
      port_hi: '0,
      mss: 16'd1460,
      wscale: '0
  };

  localparam cfg_bank_t CFG_BANK_RESET = '{
      service: {SERVICES{SERVICE_RESET}},
      port_inside: '0,
      mss_table: {16'd1460, 16'd1452, 16'd1440, 16'd1400, 16'd1360, 16'd1300, 16'd1220, 16'd536},
      handshake_ms: TIMEOUT_W'(5000),
      idle_ms: TIMEOUT_W'(300000),
      close_ms: TIMEOUT_W'(10000),
      scan_interval: SCAN_INTERVAL_W'(64)
  };

  localparam logic [TIMEOUT_W-1:0] GRACE_MS_RESET = TIMEOUT_W'(10000);
  localparam logic [SLOT_SEC_W-1:0] SLOT_SEC_RESET = SLOT_SEC_W'(8);

  // a bank as the commit holds it, with the slot length and grace period of the commit
  typedef struct packed {
    logic [SLOT_SEC_W-1:0] slot_sec;
    logic [TIMEOUT_W-1:0]  grace_ms;
    cfg_bank_t             settings;
  } commit_bank_t;

  localparam commit_bank_t COMMIT_BANK_RESET = '{
      slot_sec: SLOT_SEC_RESET,
      grace_ms: GRACE_MS_RESET,
      settings: CFG_BANK_RESET
  };

  // the commit is built as two halves, which the layout takes as units of their own
  localparam int COMMIT_W = $bits(commit_bank_t);
  localparam int COMMIT_LOW_W = COMMIT_W / 2;
  localparam int COMMIT_HIGH_W = COMMIT_W - COMMIT_LOW_W;
  localparam logic [COMMIT_LOW_W-1:0] COMMIT_LOW_RESET = COMMIT_BANK_RESET[COMMIT_LOW_W-1:0];
  localparam logic [COMMIT_HIGH_W-1:0] COMMIT_HIGH_RESET = COMMIT_BANK_RESET[COMMIT_W-1:COMMIT_LOW_W];

  // pipeline items
  typedef enum logic [1:0] {
    ITEM_HDR  = 2'd0,
    ITEM_INIT = 2'd1,
    ITEM_SCAN = 2'd2,
    ITEM_SW   = 2'd3
  } item_kind_e;

  typedef enum logic [2:0] {
    OP_NONE   = 3'd0,
    OP_INSERT = 3'd1,
    OP_DELETE = 3'd2,
    OP_READ   = 3'd3
  } sw_op_e;

  typedef enum logic [2:0] {
    RES_OK        = 3'd0,
    RES_NOT_FOUND = 3'd1,
    RES_UPDATED   = 3'd2,
    RES_FULL      = 3'd3
  } sw_result_e;

  // software op as it enters the pipeline
  typedef struct packed {
    sw_op_e            op;
    logic              learned;
    logic              ipv4;
    logic [31:0]       value;
    logic [ADDR_W-1:0] client_addr;
    logic [ADDR_W-1:0] server_addr;
    logic [PORT_W-1:0] client_port;
    logic [PORT_W-1:0] server_port;
  } sw_cmd_t;

  typedef struct packed {
    sw_result_e       result;
    logic [SUB_W-1:0] subtable;
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
    flow_entry_t      entry;
  } sw_resp_t;

  // context sampled at S0 and carried by every item
  typedef struct packed {
    item_kind_e            kind;
    logic [MS_BITS-1:0]    ms;
    logic [SLOT_BITS-1:0]  slot;
    logic                  bank;
    logic                  grace;
    logic                  clear;
    logic [SCAN_POS_W-1:0] maint_pos;
    logic [SEQ_W-1:0]      seq;
  } item_ctx_t;

  // message words of both hashes, little-endian as SipHash reads them
  typedef struct packed {
    logic [63:0] m5_mac;
    logic [63:0] m4_mac;
    logic [63:0] m4_flow;
    logic [63:0] m3;
    logic [63:0] m2;
    logic [63:0] m1;
    logic [63:0] m0;
  } sip_msg_t;

  // siphash state, v3 down to v0
  typedef logic [3:0][HASH_W-1:0] sip_lanes_t;

  // what classification tells the later stages about an item
  typedef struct packed {
    row_e                row;
    logic                outbound;
    logic                spoofed;
    logic                lookup;
    logic                mac_needed;
    logic [SVC_W-1:0]    service;
    mode_e               mode;
    logic                learning;
    logic                fin;
    logic                ack_bearing;
    logic                ipv4;
    logic [31:0]         seq;
    logic [31:0]         cookie_rx;
    options_t            syn_options;
    logic [15:0]         adv_mss;
    logic [WSCALE_W-1:0] adv_wscale;
    logic [15:0]         open_mss;
    sw_op_e              sw_op;
    logic                sw_learned;
    logic [31:0]         sw_value;
  } item_info_t;

  // verdict fields decided at the commit stage
  typedef struct packed {
    action_e             action;
    reason_e             reason;
    column_e             column;
    logic [31:0]         value;
    logic [15:0]         mss;
    logic [WSCALE_W-1:0] wscale;
    logic                sack_ok;
  } decision_t;

  // register block
  localparam int CFG_ADDR_W = 12;
  localparam int CFG_DATA_W = 32;
  localparam int CFG_STRB_W = CFG_DATA_W / 8;
  localparam int AXI_PROT_W = 3;
  localparam int AXI_RESP_W = 2;
  localparam int STICKY_W = 3;
  localparam int STICKY_EVT_LOST = 0;
  localparam int STICKY_TIME_STEP = 1;
  localparam int STICKY_KEY_REFUSED = 2;

  // counters at 0x400, 0x440 and 0x480, in address order
  localparam int COUNTERS = 11;
  localparam int DROP_COUNTERS = 7;

  // helpers
  function automatic logic expiry_live(logic [MS_BITS-1:0] expiry, logic [MS_BITS-1:0] now);
    logic [MS_BITS-1:0] diff;
    diff = expiry - now;
    return !diff[MS_BITS-1] && (diff != '0);
  endfunction

  // a refresh is due once less than seven eighths of the timeout remains
  function automatic logic [TIMEOUT_W-1:0] refresh_limit(logic [TIMEOUT_W-1:0] timeout);
    return timeout - (timeout >> 3);
  endfunction

  function automatic logic remaining_below(logic [MS_BITS-1:0] remaining,
                                           logic [TIMEOUT_W-1:0] limit);
    return remaining < MS_BITS'(limit);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // only the valid and expiry fields decide
  function automatic logic entry_live(flow_entry_t entry, logic [MS_BITS-1:0] now);
    return entry.valid && expiry_live(entry.expiry, now);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
