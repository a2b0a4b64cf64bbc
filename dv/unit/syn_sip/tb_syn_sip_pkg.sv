package tb_syn_sip_pkg;
  import shm_syn_pkg::*;

  localparam int FLOW_BYTES = 36;
  localparam int MAC_BYTES = 45;

  typedef logic [MAC_BYTES-1:0][7:0] message_t;

  typedef struct {
    logic [KEY_W-1:0]        key;
    message_t                message;
    logic [HASH_W-1:0] flow;
    logic [HASH_W-1:0]       mac;
  } vector_t;

  typedef struct {
    logic [63:0] v0;
    logic [63:0] v1;
    logic [63:0] v2;
    logic [63:0] v3;
  } sip_state_t;

  function automatic logic [63:0] rotl(logic [63:0] x, int bits);
    return (x << bits) | (x >> (64 - bits));
  endfunction

  function automatic sip_state_t sip_round(sip_state_t s);
    s.v0 = s.v0 + s.v1;
    s.v1 = rotl(s.v1, 13) ^ s.v0;
    s.v0 = rotl(s.v0, 32);
    s.v2 = s.v2 + s.v3;
    s.v3 = rotl(s.v3, 16) ^ s.v2;
    s.v0 = s.v0 + s.v3;
    s.v3 = rotl(s.v3, 21) ^ s.v0;
    s.v2 = s.v2 + s.v1;
    s.v1 = rotl(s.v1, 17) ^ s.v2;
    s.v2 = rotl(s.v2, 32);
    return s;
  endfunction

  // message bytes are in send order, so byte i is message[i]
  function automatic logic [63:0] word_of(message_t message, int length, int index);
    logic [63:0] word = '0;
    for (int b = 0; b < 8; b++) begin
      if (8 * index + b < length) word[8*b+:8] = message[8*index+b];
    end
    if (index == length / 8) word[63:56] = 8'(length);
    return word;
  endfunction

  function automatic logic [HASH_W-1:0] siphash(logic [KEY_W-1:0] key, message_t message,
                                                int length);
    sip_state_t s;
    logic [63:0] word;
    s.v0 = key[63:0] ^ 64'h736f_6d65_7073_6575;
    s.v1 = key[127:64] ^ 64'h646f_7261_6e64_6f6d;
    s.v2 = key[63:0] ^ 64'h6c79_6765_6e65_7261;
    s.v3 = key[127:64] ^ 64'h7465_6462_7974_6573;

    for (int i = 0; i <= length / 8; i++) begin
      word = word_of(message, length, i);
      s.v3 ^= word;
      s = sip_round(sip_round(s));
      s.v0 ^= word;
    end

    s.v2 ^= 64'hff;
    for (int r = 0; r < 4; r++) s = sip_round(s);
    return s.v0 ^ s.v1 ^ s.v2 ^ s.v3;
  endfunction

  function automatic sip_msg_t sip_msg_of(message_t message);
    sip_msg_t msg;
    msg.m0 = word_of(message, MAC_BYTES, 0);
    msg.m1 = word_of(message, MAC_BYTES, 1);
    msg.m2 = word_of(message, MAC_BYTES, 2);
    msg.m3 = word_of(message, MAC_BYTES, 3);
    msg.m4_flow = word_of(message, FLOW_BYTES, 4);
    msg.m4_mac = word_of(message, MAC_BYTES, 4);
    msg.m5_mac = word_of(message, MAC_BYTES, 5);
    return msg;
  endfunction

  // byte layout of the flow and mac messages, addresses and numbers in network order
  function automatic message_t message_of(tuple_t tuple, logic [31:0] isn, options_t options,
                                          logic [SLOT_BITS-1:0] slot);
    message_t message;
    for (int b = 0; b < 16; b++) begin
      message[b] = tuple.client_addr[127-8*b-:8];
      message[16+b] = tuple.server_addr[127-8*b-:8];
    end
    message[32] = tuple.client_port[15:8];
    message[33] = tuple.client_port[7:0];
    message[34] = tuple.server_port[15:8];
    message[35] = tuple.server_port[7:0];
    for (int b = 0; b < 4; b++) begin
      message[36+b] = isn[31-8*b-:8];
      message[41+b] = slot[31-8*b-:8];
    end
    message[40] = options;
    return message;
  endfunction

  // the vector printed in the appendix of "SipHash: a fast short-input PRF"
  function automatic bit paper_vector_ok();
    message_t message = '0;
    logic [KEY_W-1:0] key;
    for (int b = 0; b < 16; b++) key[8*b+:8] = 8'(b);
    for (int b = 0; b < 15; b++) message[b] = 8'(b);
    return siphash(key, message, 15) == 64'ha129_ca61_49be_45e5;
  endfunction

endpackage
