module tb_syn_sip;
  import shm_syn_pkg::*;
  import tb_random_pkg::*;
  import tb_syn_sip_pkg::*;

  localparam int FLOW_DELAY = STAGE_FLOW_HASH - STAGE_ROUND0;
  localparam int MAC_DELAY = STAGE_MAC - STAGE_ROUND0;
  localparam int MAX_GAP = MAC_DELAY + 2;
  localparam int RANDOM_CYCLES = 40_000;
  localparam int PHASE_CYCLES = 1_000;
  localparam int REPORT_LIMIT = 20;

  logic                  clk;
  logic                  rst_n;
  logic     [ KEY_W-1:0] key;
  logic                  valid;
  logic                  mac_valid;
  sip_msg_t              msg;
  logic                  flow_valid;
  logic     [HASH_W-1:0] flow_hash;
  logic                  mac_out_valid;
  logic     [HASH_W-1:0] mac;

  shm_syn_sip dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_key       (key),
      .i_valid     (valid),
      .i_mac_valid (mac_valid),
      .i_msg       (msg),
      .o_flow_valid(flow_valid),
      .o_flow_hash (flow_hash),
      .o_mac_valid (mac_out_valid),
      .o_mac       (mac)
  );

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  // expected outputs by the cycle they are due in
  logic [HASH_W-1:0] flow_due[int];
  logic [HASH_W-1:0] mac_due[int];
  int cycle = 0;
  longint unsigned seed_value = 64'h5359_4e53_4950_0001;
  int passed = 0;
  int failed = 0;

  // output history for the hold checks
  bit flow_seen = 0;
  bit mac_seen = 0;
  logic [HASH_W-1:0] flow_last;
  logic [HASH_W-1:0] mac_last;

  // what the run reached
  int flow_items = 0;
  int mac_items = 0;
  int back_to_back = 0;
  int gap_hits[MAX_GAP+1];
  int resets_in_flight = 0;
  int vectors_run = 0;
  int last_item = -1000;

  function automatic void report(bit ok, string text);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_LIMIT) $display("cycle %0d: %s", cycle, text);
    end
  endfunction

  function automatic logic [127:0] draw128();
    return {draw64(), draw64()};
  endfunction

  function automatic tuple_t random_tuple();
    tuple_t tuple;
    tuple.client_addr = draw128();
    tuple.server_addr = draw128();
    if (chance(50)) begin
      tuple.client_addr = {80'h0, 16'hffff, tuple.client_addr[31:0]};
      tuple.server_addr = {80'h0, 16'hffff, tuple.server_addr[31:0]};
    end
    tuple.client_port = 16'(draw64());
    tuple.server_port = 16'(draw64());
    return tuple;
  endfunction

  function automatic message_t random_message();
    options_t options;
    options.mss_idx = MSS_IDX_W'(draw(MSS_ENTRIES));
    options.wscale  = WSCALE_W'(draw(16));
    options.sack_ok = chance(50);
    return message_of(random_tuple(), 32'(draw64()), options, SLOT_BITS'(draw64()));
  endfunction

  // outputs of the current cycle, sampled before its inputs change
  function automatic void check_outputs();
    if (!rst_n) return;

    if (flow_valid) begin
      if (!flow_due.exists(cycle)) begin
        report(0, $sformatf("flow hash %016h valid with no item due", flow_hash));
      end else begin
        report(flow_hash == flow_due[cycle], $sformatf(
               "flow hash expected %016h seen %016h", flow_due[cycle], flow_hash));
        flow_due.delete(cycle);
      end
      flow_seen = 1;
      flow_last = flow_hash;
    end else begin
      if (flow_due.exists(cycle)) begin
        report(0, $sformatf("flow hash %016h due but not valid", flow_due[cycle]));
        flow_due.delete(cycle);
      end
      if (flow_seen) report(flow_hash == flow_last, "flow hash changed with no item");
    end

    if (mac_out_valid) begin
      if (!mac_due.exists(cycle)) begin
        report(0, $sformatf("mac %016h valid with no item due", mac));
      end else begin
        report(mac == mac_due[cycle], $sformatf("mac expected %016h seen %016h", mac_due[cycle], mac
               ));
        mac_due.delete(cycle);
      end
      mac_seen = 1;
      mac_last = mac;
    end else begin
      if (mac_due.exists(cycle)) begin
        report(0, $sformatf("mac %016h due but not valid", mac_due[cycle]));
        mac_due.delete(cycle);
      end
      if (mac_seen) report(mac == mac_last, "mac changed with no mac item");
    end
  endfunction

  // one cycle: check the outputs, then drive the inputs sampled at the next rising edge
  task automatic step(bit item, bit with_mac, message_t message, bit reset = 0);
    @(negedge clk);
    cycle++;
    check_outputs();

    rst_n = !reset;
    valid = item && !reset;
    mac_valid = item && with_mac && !reset;
    msg = item ? sip_msg_of(message) : sip_msg_t'(draw128());

    if (reset) begin
      if (flow_due.num() != 0 || mac_due.num() != 0) resets_in_flight++;
      flow_due.delete();
      mac_due.delete();
      flow_seen = 0;
      mac_seen  = 0;
    end else if (item) begin
      flow_due[cycle+FLOW_DELAY] = siphash(key, message, FLOW_BYTES);
      flow_items++;
      if (with_mac) begin
        mac_due[cycle+MAC_DELAY] = siphash(key, message, MAC_BYTES);
        mac_items++;
      end
      if (cycle - last_item == 1) back_to_back++;
      if (cycle - last_item <= MAX_GAP) gap_hits[cycle-last_item]++;
      last_item = cycle;
    end
  endtask

  task automatic idle(int cycles);
    for (int c = 0; c < cycles; c++) step(0, 0, '0);
  endtask

  task automatic drain();
    idle(MAC_DELAY + 2);
  endtask

  task automatic reset_cycles(int cycles);
    for (int c = 0; c < cycles; c++) step(0, 0, '0, 1);
  endtask

  // the key may change only with the pipeline empty
  task automatic new_key(logic [KEY_W-1:0] value);
    drain();
    key = value;
  endtask

  // vectors of the siphash24 package, back to back while the key stays
  task automatic run_vectors(string path);
    int fd;
    int count;
    logic [MAC_BYTES*8-1:0] bytes;
    vector_t v;
    bit mac_every;

    fd = $fopen(path, "r");
    report(fd != 0, $sformatf("cannot open vector file %s", path));
    if (fd == 0) return;

    for (int pass = 0; pass < 2; pass++) begin
      void'($fseek(fd, 0, 0));
      mac_every = pass == 0;
      forever begin
        count = $fscanf(fd, "%h %h %h %h\n", v.key, bytes, v.flow, v.mac);
        if (count != 4) break;
        for (int b = 0; b < MAC_BYTES; b++) v.message[b] = bytes[8*(MAC_BYTES-1-b)+:8];

        if (pass == 0) begin
          report(siphash(v.key, v.message, FLOW_BYTES) == v.flow, $sformatf(
                 "reference flow hash differs from vector %0d", vectors_run));
          report(siphash(v.key, v.message, MAC_BYTES) == v.mac, $sformatf(
                 "reference mac differs from vector %0d", vectors_run));
          vectors_run++;
        end

        if (v.key != key) new_key(v.key);
        step(1, mac_every || chance(50), v.message);
        if (pass == 1 && chance(30)) idle(1 + draw(4));
      end
    end
    $fclose(fd);
    drain();
  endtask

  // two items at every distance, each with or without a mac
  task automatic run_gaps();
    new_key(draw128());
    for (int gap = 1; gap <= MAX_GAP; gap++) begin
      for (int combo = 0; combo < 4; combo++) begin
        step(1, combo[0], random_message());
        idle(gap - 1);
        step(1, combo[1], random_message());
        drain();
      end
    end
  endtask

  // operand values that stress the carries of the round additions
  task automatic run_edges();
    message_t message;
    logic [KEY_W-1:0] keys[4] = '{'0, '1, {64'h0, 64'hffff_ffff_ffff_ffff}, 128'h1};
    for (int k = 0; k < 4; k++) begin
      new_key(keys[k]);
      for (int pattern = 0; pattern < 4; pattern++) begin
        for (int b = 0; b < MAC_BYTES; b++) begin
          case (pattern)
            0: message[b] = 8'h00;
            1: message[b] = 8'hff;
            2: message[b] = (b % 2 == 0) ? 8'haa : 8'h55;
            default: message[b] = 8'(b);
          endcase
        end
        step(1, 1, message);
      end
    end
    drain();
  endtask

  // random items in phases of density and mac share, with resets that cut items in flight
  task automatic run_random();
    int density;
    int mac_pct;
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      if (c % PHASE_CYCLES == 0) begin
        new_key(draw128());
        density = (draw(4) == 0) ? 100 : 10 + draw(91);
        mac_pct = (draw(4) == 0) ? (draw(2) == 0 ? 0 : 100) : draw(101);
      end
      if (c % (RANDOM_CYCLES / 8) == RANDOM_CYCLES / 16) begin
        reset_cycles(1 + draw(3));
        if (chance(50)) step(1, 1, random_message());
      end
      step(chance(density), chance(mac_pct), random_message());
    end
    drain();
  endtask

  initial begin
    string path;

    rst_n = 1'b0;
    key = '0;
    valid = 1'b0;
    mac_valid = 1'b0;
    msg = '0;
    void'($value$plusargs("seed=%d", seed_value));
    seed(seed_value);

    report(paper_vector_ok(), "reference disagrees with the SipHash paper's vector");

    reset_cycles(4);
    step(1, 1, random_message());
    drain();

    if ($value$plusargs("vectors=%s", path)) run_vectors(path);
    else report(0, "no +vectors=<file> given");

    run_gaps();
    run_edges();
    run_random();

    report(vectors_run > 0, "no vector read");
    for (int gap = 1; gap <= MAX_GAP; gap++) begin
      report(gap_hits[gap] > 0, $sformatf("no pair of items %0d cycles apart", gap));
    end
    report(resets_in_flight > 0, "no reset with items in flight");
    $display("%0d vectors, %0d flow items, %0d mac items, %0d back to back, %0d resets in flight",
             vectors_run, flow_items, mac_items, back_to_back, resets_in_flight);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "siphash engine mismatches");
    $finish;
  end

endmodule
