`include "tb_block.svh"

module tb_top;
  import `TB_BLOCK_PKG::*;
  import tb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam realtime HALF_PERIOD = 1.5ns;
  localparam longint RESET_CYCLES = 8;

  localparam string PROFILE = `TB_PROFILE;

  typedef enum int {
    FILE_ACCEPT,
    FILE_VERDICT,
    FILE_EVENT,
    FILE_AXI
  } expect_file_e;

  logic                 clk;
  logic                 rst_n;
  logic                 s_axis_desc_tvalid;
  logic                 s_axis_desc_tready;
  logic [   DESC_W-1:0] s_axis_desc_tdata;
  logic [         63:0] time_ns;
  logic                 m_axis_verdict_tvalid;
  logic                 m_axis_verdict_tready;
  logic [VERDICT_W-1:0] m_axis_verdict_tdata;
  logic                 m_axis_event_tvalid;
  logic                 m_axis_event_tready;
  logic [  EVENT_W-1:0] m_axis_event_tdata;
  logic                 awvalid;
  logic                 awready;
  logic [         11:0] awaddr;
  logic                 wvalid;
  logic                 wready;
  logic [         31:0] wdata;
  logic [          3:0] wstrb;
  logic                 bvalid;
  logic                 bready;
  logic [          1:0] bresp;
  logic                 arvalid;
  logic                 arready;
  logic [         11:0] araddr;
  logic                 rvalid;
  logic                 rready;
  logic [         31:0] rdata;
  logic [          1:0] rresp;

  `TB_DUT dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_s_axis_desc_tvalid   (s_axis_desc_tvalid),
      .o_s_axis_desc_tready   (s_axis_desc_tready),
      .i_s_axis_desc_tdata    (s_axis_desc_tdata),
      .i_time_ns              (time_ns),
      .o_m_axis_verdict_tvalid(m_axis_verdict_tvalid),
      .i_m_axis_verdict_tready(m_axis_verdict_tready),
      .o_m_axis_verdict_tdata (m_axis_verdict_tdata),
      .o_m_axis_event_tvalid  (m_axis_event_tvalid),
      .i_m_axis_event_tready  (m_axis_event_tready),
      .o_m_axis_event_tdata   (m_axis_event_tdata),
      .i_s_axi_cfg_awvalid    (awvalid),
      .o_s_axi_cfg_awready    (awready),
      .i_s_axi_cfg_awaddr     (awaddr),
      .i_s_axi_cfg_awprot     (3'b000),
      .i_s_axi_cfg_wvalid     (wvalid),
      .o_s_axi_cfg_wready     (wready),
      .i_s_axi_cfg_wdata      (wdata),
      .i_s_axi_cfg_wstrb      (wstrb),
      .o_s_axi_cfg_bvalid     (bvalid),
      .i_s_axi_cfg_bready     (bready),
      .o_s_axi_cfg_bresp      (bresp),
      .i_s_axi_cfg_arvalid    (arvalid),
      .o_s_axi_cfg_arready    (arready),
      .i_s_axi_cfg_araddr     (araddr),
      .i_s_axi_cfg_arprot     (3'b000),
      .o_s_axi_cfg_rvalid     (rvalid),
      .i_s_axi_cfg_rready     (rready),
      .o_s_axi_cfg_rdata      (rdata),
      .o_s_axi_cfg_rresp      (rresp)
  );

  // stimulus
  desc_item_t descs[$];
  time_item_t times[$];
  level_item_t verdict_ready_levels[$];
  level_item_t event_ready_levels[$];
  write_item_t writes[$];
  read_item_t reads[$];
  reset_item_t resets[$];

  tb_expect accepts;
  tb_expect verdicts;
  tb_expect events;
  tb_expect write_responses;
  tb_expect read_responses;

  // driver state
  longint cycle;
  longint reset_end;
  int segment;
  bit load_failed;
  bit desc_active;
  bit write_active;
  bit aw_done;
  bit w_done;
  bit read_active;
  bit ar_done;

  // previous cycle for the hold checks
  bit verdict_stalled;
  bit event_stalled;
  bit b_stalled;
  bit r_stalled;
  logic [VERDICT_W-1:0] verdict_held;
  logic [EVENT_W-1:0] event_held;
  logic [1:0] b_held;
  logic [33:0] r_held;

  // file reading
  function automatic string trimmed(string line);
    int last;
    last = line.len() - 1;
    while (last >= 0 && is_space(line.getc(last))) last--;
    return (last < 0) ? "" : line.substr(0, last);
  endfunction

  function automatic string basename(string path);
    int last;
    int first;
    last = path.len() - 1;
    while (last > 0 && path.getc(last) == "/") last--;
    first = last;
    while (first > 0 && path.getc(first - 1) != "/") first--;
    return path.substr(first, last);
  endfunction

  function automatic void load_error(string text);
    report(text);
    load_failed = 1;
  endfunction

  function automatic int open_file(string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) load_error($sformatf("cannot open %s", path));
    return fd;
  endfunction

  task automatic load_stimulus(string path);
    int fd;
    int line_number;
    string line;
    string tokens[$];
    longint last;
    longint line_cycle;
    logic [DESC_W-1:0] desc;
    logic [VALUE_W-1:0] value;
    logic [63:0] number;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strobe;
    bit have_end;
    bit ok;

    fd = open_file(path);
    if (fd == 0) return;
    line_number = 0;
    last = 0;
    have_end = 0;
    segment = 0;

    forever begin
      if ($fgets(line, fd) == 0) break;
      line_number++;
      split(line, tokens);
      if (tokens.size() == 0) continue;

      if (tokens[0].getc(0) == "#") begin
        if (line_number == 1 && tokens.size() == 3 && tokens[0] == "#" && tokens[1] == "profile" &&
            tokens[2] != PROFILE)
          load_error({path, " asks for profile ", tokens[2], " but this build is ", PROFILE});
        continue;
      end

      ok = !have_end && tokens.size() >= 2 && parse_cycle(tokens[1], 0, line_cycle) &&
          (line_cycle == NOT_CHECKED || line_cycle >= last);
      if (ok) begin
        case (tokens[0])
          "T": begin
            ok = tokens.size() == 4 && parse_hex(tokens[2], 16, value) &&
                parse_dec(tokens[3], number);
            if (ok) times.push_back('{line_cycle, value[63:0], number});
          end
          "H": begin
            ok = tokens.size() == 3 && parse_desc(tokens[2], desc);
            if (ok) descs.push_back('{line_cycle, segment, desc});
          end
          "VR", "ER": begin
            ok = tokens.size() == 3 && (tokens[2] == "0" || tokens[2] == "1");
            if (ok && tokens[0] == "VR")
              verdict_ready_levels.push_back('{line_cycle, tokens[2] == "1"});
            if (ok && tokens[0] == "ER")
              event_ready_levels.push_back('{line_cycle, tokens[2] == "1"});
          end
          "W": begin
            ok = (tokens.size() == 4 || tokens.size() == 5) && parse_hex(tokens[2], 8, value) &&
                value < 'h1000;
            addr = value[11:0];
            ok = ok && parse_hex(tokens[3], 8, value);
            data = value[31:0];
            strobe = 4'hf;
            if (ok && tokens.size() == 5) begin
              ok = parse_hex(tokens[4], 1, value);
              strobe = value[3:0];
            end
            if (ok) writes.push_back('{line_cycle, segment, addr, data, strobe});
          end
          "RD": begin
            ok = tokens.size() == 3 && parse_hex(tokens[2], 8, value) && value < 'h1000;
            if (ok) reads.push_back('{line_cycle, segment, value[11:0]});
          end
          "RST": begin
            ok = tokens.size() == 3 && parse_dec(tokens[2], number) && number != 0 &&
                number < 64'h1_0000_0000;
            if (ok) begin
              resets.push_back('{line_cycle, longint'(number)});
              segment++;
            end
          end
          "END": begin
            ok = tokens.size() == 2;
            have_end = ok;
            end_cycle = line_cycle;
          end
          default: ok = 0;
        endcase
      end
      if (!ok)
        load_error($sformatf("%s line %0d cannot be parsed: %s", path, line_number, trimmed(line)));
      else if (line_cycle != NOT_CHECKED) last = line_cycle;
    end
    $fclose(fd);

    if (!have_end) load_error($sformatf("%s has no END line", path));
  endtask

  task automatic load_expect(string path, expect_file_e kind);
    int fd;
    int line_number;
    string line;
    string tokens[$];
    longint last;
    longint line_cycle;
    logic [VALUE_W-1:0] value;
    logic [63:0] number;
    bit ok;

    fd = open_file(path);
    if (fd == 0) return;
    line_number = 0;
    last = 0;

    forever begin
      if ($fgets(line, fd) == 0) break;
      line_number++;
      split(line, tokens);
      if (tokens.size() == 0 || tokens[0].getc(0) == "#") continue;

      case (kind)
        FILE_ACCEPT: begin
          ok = tokens.size() == 1 && parse_cycle(tokens[0], 1, line_cycle) &&
              (line_cycle == NOT_CHECKED || line_cycle >= last);
          if (ok) accepts.add(line_cycle, '0, '0);
        end
        FILE_VERDICT: begin
          ok = tokens.size() == 2 && parse_cycle(tokens[0], 1, line_cycle) &&
              (line_cycle == NOT_CHECKED || line_cycle >= last) &&
              parse_hex(tokens[1], VERDICT_W / 4, value);
          if (ok) verdicts.add(line_cycle, value, '1);
        end
        FILE_EVENT: begin
          ok = tokens.size() == 2 && parse_cycle(tokens[0], 1, line_cycle) &&
              (line_cycle == NOT_CHECKED || line_cycle >= last) &&
              parse_hex(tokens[1], EVENT_W / 4, value);
          if (ok) events.add(line_cycle, value, '1);
        end
        default: begin
          ok = tokens.size() >= 3 && parse_cycle(tokens[1], 1, line_cycle) &&
              (line_cycle == NOT_CHECKED || line_cycle >= last) && parse_dec(tokens[2], number) &&
              number < 4;
          if (ok && tokens[0] == "B" && tokens.size() == 3) begin
            write_responses.add(line_cycle, VALUE_W'(number[1:0]), VALUE_W'(3));
          end else if (ok && tokens[0] == "R" && tokens.size() == 4 && parse_hex(
                  tokens[3], 8, value
              )) begin
            read_responses.add(line_cycle, VALUE_W'({number[1:0], value[31:0]}),
                               VALUE_W'(34'h3_ffff_ffff));
          end else begin
            ok = 0;
          end
        end
      endcase
      if (!ok)
        load_error($sformatf("%s line %0d cannot be parsed: %s", path, line_number, trimmed(line)));
      else if (line_cycle != NOT_CHECKED) last = line_cycle;
    end
    $fclose(fd);
  endtask

  // drive the inputs of cycle c, away from the edge that samples them
  task automatic drive(longint c);
    if (resets.size() != 0 && resets[0].cycle <= c) begin
      reset_end = c + resets[0].length;
      void'(resets.pop_front());
      segment++;

      // requests from before the reset line are dropped, presented or not
      while (descs.size() != 0 && descs[0].segment < segment) void'(descs.pop_front());
      while (writes.size() != 0 && writes[0].segment < segment) void'(writes.pop_front());
      while (reads.size() != 0 && reads[0].segment < segment) void'(reads.pop_front());
      desc_active  = 0;
      write_active = 0;
      read_active  = 0;
    end
    rst_n = c >= 0 && c >= reset_end;

    // parser
    if (!desc_active && descs.size() != 0 && descs[0].cycle <= c) desc_active = 1;
    s_axis_desc_tvalid = desc_active && rst_n;
    if (desc_active) s_axis_desc_tdata = descs[0].data;

    // time base, with the first T line also giving the cycles before it
    while (times.size() > 1 && times[1].cycle <= c) void'(times.pop_front());
    if (times.size() != 0) time_ns = times[0].ns + 64'(c - times[0].cycle) * times[0].increment;

    // verdict sink and collector
    while (verdict_ready_levels.size() != 0 && verdict_ready_levels[0].cycle <= c)
      m_axis_verdict_tready = verdict_ready_levels.pop_front().value;
    while (event_ready_levels.size() != 0 && event_ready_levels[0].cycle <= c)
      m_axis_event_tready = event_ready_levels.pop_front().value;

    // cpu writes
    if (!write_active && writes.size() != 0 && writes[0].cycle <= c) begin
      write_active = 1;
      aw_done = 0;
      w_done = 0;
      awaddr = writes[0].addr;
      wdata = writes[0].data;
      wstrb = writes[0].strobe;
    end
    awvalid = write_active && !aw_done && rst_n;
    wvalid  = write_active && !w_done && rst_n;

    // cpu reads
    if (!read_active && reads.size() != 0 && reads[0].cycle <= c) begin
      read_active = 1;
      ar_done = 0;
      araddr = reads[0].addr;
    end
    arvalid = read_active && !ar_done && rst_n;
  endtask

  function automatic void check_quiet(longint c);
    string names;
    names = "";
    if (s_axis_desc_tready) names = {names, " o_s_axis_desc_tready"};
    if (awready) names = {names, " o_s_axi_cfg_awready"};
    if (wready) names = {names, " o_s_axi_cfg_wready"};
    if (arready) names = {names, " o_s_axi_cfg_arready"};
    if (m_axis_verdict_tvalid) names = {names, " o_m_axis_verdict_tvalid"};
    if (m_axis_event_tvalid) names = {names, " o_m_axis_event_tvalid"};
    if (bvalid) names = {names, " o_s_axi_cfg_bvalid"};
    if (rvalid) names = {names, " o_s_axi_cfg_rvalid"};
    if (names != "") report($sformatf("reset cycle %0d high:%s", c, names));
  endfunction

  function automatic void hold_error(string stream, longint c, string held, logic valid,
                                     string seen);
    report($sformatf(
           "%s hold expected (%0d, %s) seen (%0d, valid %0d %s)", stream, c, held, c, valid, seen));
  endfunction

  function automatic void check_holds(longint c);
    string held;
    string seen;

    if (verdict_stalled && !(m_axis_verdict_tvalid && m_axis_verdict_tdata == verdict_held)) begin
      held = $sformatf("%04h", verdict_held);
      seen = $sformatf("%04h", m_axis_verdict_tdata);
      hold_error("verdict", c, held, m_axis_verdict_tvalid, seen);
    end
    if (event_stalled && !(m_axis_event_tvalid && m_axis_event_tdata == event_held)) begin
      held = $sformatf("%032h", event_held);
      seen = $sformatf("%032h", m_axis_event_tdata);
      hold_error("event", c, held, m_axis_event_tvalid, seen);
    end
    if (b_stalled && !(bvalid && bresp == b_held)) begin
      held = $sformatf("%0d", b_held);
      seen = $sformatf("%0d", bresp);
      hold_error("write", c, held, bvalid, seen);
    end
    if (r_stalled && !(rvalid && {rresp, rdata} == r_held)) begin
      held = $sformatf("%0d %08h", r_held[33:32], r_held[31:0]);
      seen = $sformatf("%0d %08h", rresp, rdata);
      hold_error("read", c, held, rvalid, seen);
    end
  endfunction

  function automatic void take_handshakes(longint c);
    if (s_axis_desc_tvalid && s_axis_desc_tready) begin
      accepts.observe(c, '0);
      void'(descs.pop_front());
      desc_active = 0;
    end

    if (m_axis_verdict_tvalid && m_axis_verdict_tready)
      verdicts.observe(c, VALUE_W'(m_axis_verdict_tdata));
    if (m_axis_event_tvalid && m_axis_event_tready) events.observe(c, VALUE_W'(m_axis_event_tdata));

    if (awvalid && awready) aw_done = 1;
    if (wvalid && wready) w_done = 1;
    if (bvalid && bready) begin
      write_responses.observe(c, VALUE_W'(bresp));
      if (write_active && aw_done && w_done) begin
        void'(writes.pop_front());
        write_active = 0;
      end
    end

    if (arvalid && arready) ar_done = 1;
    if (rvalid && rready) begin
      read_responses.observe(c, VALUE_W'({rresp, rdata}));
      if (read_active && ar_done) begin
        void'(reads.pop_front());
        read_active = 0;
      end
    end
  endfunction

  function automatic int outstanding();
    return accepts.outstanding() + verdicts.outstanding() + events.outstanding() +
        write_responses.outstanding() + read_responses.outstanding();
  endfunction

  task automatic finish_run();
    if (failures == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s %0d", test_name, failures);
      $fatal(1, "%s failed", test_name);
    end
  endtask

  // sample cycle c at its closing edge
  function automatic bit sample_cycle(longint c);
    if (!rst_n) begin
      check_quiet(c);
    end else begin
      check_holds(c);
      take_handshakes(c);
    end

    verdict_stalled = rst_n && m_axis_verdict_tvalid && !m_axis_verdict_tready;
    event_stalled = rst_n && m_axis_event_tvalid && !m_axis_event_tready;
    b_stalled = rst_n && bvalid && !bready;
    r_stalled = rst_n && rvalid && !rready;
    verdict_held = m_axis_verdict_tdata;
    event_held = m_axis_event_tdata;
    b_held = bresp;
    r_held = {rresp, rdata};

    if (c >= end_cycle && outstanding() == 0) return 1;
    if (c >= end_cycle + HANG_CYCLES) begin
      report($sformatf("hang at cycle %0d with %0d expected lines outstanding", c, outstanding()));
      accepts.drain();
      verdicts.drain();
      events.drain();
      write_responses.drain();
      read_responses.drain();
      return 1;
    end
    return 0;
  endfunction

  initial begin
    string dir;

    clk = 0;
    rst_n = 0;
    s_axis_desc_tvalid = 0;
    s_axis_desc_tdata = '0;
    time_ns = '0;
    // both sinks are ready until a VR or ER line says otherwise
    m_axis_verdict_tready = 1;
    m_axis_event_tready = 1;
    awvalid = 0;
    awaddr = '0;
    wvalid = 0;
    wdata = '0;
    wstrb = '0;
    bready = 1;
    arvalid = 0;
    araddr = '0;
    rready = 1;
    reset_end = 0;
    load_failed = 0;
    desc_active = 0;
    write_active = 0;
    aw_done = 0;
    w_done = 0;
    read_active = 0;
    ar_done = 0;
    verdict_stalled = 0;
    event_stalled = 0;
    b_stalled = 0;
    r_stalled = 0;
    failures = 0;
    end_cycle = 0;

    accepts = new("accept", SHOW_ACCEPT);
    verdicts = new("verdict", SHOW_VERDICT);
    events = new("event", SHOW_EVENT);
    write_responses = new("write", SHOW_WRITE);
    read_responses = new("read", SHOW_READ);

    // files
    if (!$value$plusargs("dir=%s", dir)) begin
      test_name = "tb_top";
      load_error("no +dir=<test folder> given");
      finish_run();
    end
    test_name = basename(dir);
    load_stimulus({dir, "/stim.txt"});
    load_expect({dir, "/exp_accept.txt"}, FILE_ACCEPT);
    load_expect({dir, "/exp_verdict.txt"}, FILE_VERDICT);
    load_expect({dir, "/exp_event.txt"}, FILE_EVENT);
    load_expect({dir, "/exp_axi.txt"}, FILE_AXI);
    if (load_failed) finish_run();

    // the drivers rebuild the segment count from the reset lines
    segment = 0;
    cycle   = -RESET_CYCLES;
    drive(cycle);
    fork
      forever #HALF_PERIOD clk = ~clk;
    join_none

    forever begin
      @(posedge clk);
      if (sample_cycle(cycle)) break;
      cycle++;
      @(negedge clk);
      drive(cycle);
    end
    finish_run();
  end

endmodule
