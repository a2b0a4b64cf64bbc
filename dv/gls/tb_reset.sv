`timescale 1ns / 1ps

module tb_reset;

  // widths of the netlist ports, which Icarus cannot take from shm_pkg
  localparam int DESC_W = 352;
  localparam int VERDICT_W = 16;
  localparam int EVENT_W = 128;
  localparam realtime HALF_PERIOD = 1.5;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 2600;
  localparam int PRINT_LIMIT = 20;
  // a 10 us step moves the millisecond clock every 100 cycles, so the window and scan logic run
  localparam logic [63:0] TIME_STEP_NS = 64'd10_000;

  // every input but the clock starts at x
  logic                 clk = 1'b0;
  logic                 rst_n;
  logic                 s_axis_desc_tvalid;
  logic [   DESC_W-1:0] s_axis_desc_tdata;
  logic [         63:0] time_ns;
  logic                 m_axis_verdict_tready;
  logic                 m_axis_event_tready;
  logic                 awvalid;
  logic [         11:0] awaddr;
  logic [          2:0] awprot;
  logic                 wvalid;
  logic [         31:0] wdata;
  logic [          3:0] wstrb;
  logic                 bready;
  logic                 arvalid;
  logic [         11:0] araddr;
  logic [          2:0] arprot;
  logic                 rready;

  wire                  s_axis_desc_tready;
  wire                  m_axis_verdict_tvalid;
  wire  [VERDICT_W-1:0] m_axis_verdict_tdata;
  wire                  m_axis_event_tvalid;
  wire  [  EVENT_W-1:0] m_axis_event_tdata;
  wire                  awready;
  wire                  wready;
  wire                  bvalid;
  wire  [          1:0] bresp;
  wire                  arready;
  wire                  rvalid;
  wire  [         31:0] rdata;
  wire  [          1:0] rresp;

  int                   cycle;
  int                   failures;

  shm_top dut (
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
      .i_s_axi_cfg_awprot     (awprot),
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
      .i_s_axi_cfg_arprot     (arprot),
      .o_s_axi_cfg_rvalid     (rvalid),
      .i_s_axi_cfg_rready     (rready),
      .o_s_axi_cfg_rdata      (rdata),
      .o_s_axi_cfg_rresp      (rresp)
  );

  always #HALF_PERIOD clk = ~clk;

  task automatic check_control(string name, logic value);
    bit bad;
    bad = (cycle < 0) ? value !== 1'b0 : value !== 1'b0 && value !== 1'b1;
    if (bad) begin
      failures++;
      if (failures <= PRINT_LIMIT) $display("cycle %0d %s is %b", cycle, name, value);
    end
  endtask

  task automatic check_outputs();
    check_control("o_s_axis_desc_tready", s_axis_desc_tready);
    check_control("o_m_axis_verdict_tvalid", m_axis_verdict_tvalid);
    check_control("o_m_axis_event_tvalid", m_axis_event_tvalid);
    check_control("o_s_axi_cfg_awready", awready);
    check_control("o_s_axi_cfg_wready", wready);
    check_control("o_s_axi_cfg_bvalid", bvalid);
    check_control("o_s_axi_cfg_arready", arready);
    check_control("o_s_axi_cfg_rvalid", rvalid);
  endtask

  initial begin
    failures = 0;
    cycle = -RESET_CYCLES - 1;

    // reset with the inputs idle, from the first falling edge on
    @(negedge clk);
    rst_n = 1'b0;
    s_axis_desc_tvalid = 1'b0;
    s_axis_desc_tdata = '0;
    time_ns = 64'd1_000_000_000;
    m_axis_verdict_tready = 1'b1;
    m_axis_event_tready = 1'b1;
    awvalid = 1'b0;
    awaddr = '0;
    awprot = '0;
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    bready = 1'b1;
    arvalid = 1'b0;
    araddr = '0;
    arprot = '0;
    rready = 1'b1;

    // every control output is low once the first reset edge has passed
    for (cycle = -RESET_CYCLES; cycle < 0; cycle++) begin
      @(negedge clk);
      time_ns = time_ns + TIME_STEP_NS;
      if (cycle > -RESET_CYCLES) check_outputs();
    end
    rst_n = 1'b1;

    // control outputs a quarter period before every rising edge after reset
    for (cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      #(HALF_PERIOD / 2);
      check_outputs();
      @(negedge clk);
      time_ns = time_ns + TIME_STEP_NS;
    end

    if (failures == 0) begin
      $display("PASS reset_from_x %0d cycles", CHECK_CYCLES);
      $finish;
    end
    $display("FAIL reset_from_x %0d", failures);
    $fatal(1, "control outputs unknown after reset");
  end

endmodule
