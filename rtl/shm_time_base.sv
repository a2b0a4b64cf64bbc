module shm_time_base #(
    parameter int TIME_W = 64,
    parameter int MS_W = 32,
    parameter int WINDOW_W = 16,
    parameter int EPOCH_W = 16,
    parameter longint unsigned NS_PER_MS = 64'd1_000_000,
    parameter longint unsigned STEP_LIMIT_NS = 64'd1_000_000
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic [  TIME_W-1:0] i_time_ns,
    input  logic [WINDOW_W-1:0] i_window_ms,
    input  logic                i_mode_flip,
    output logic                o_ms_tick,
    output logic                o_time_step,
    output logic                o_window_end,
    output logic [    MS_W-1:0] o_ms,
    output logic [ EPOCH_W-1:0] o_epoch
);

  logic                anchored_r;
  logic [  TIME_W-1:0] prev_time_r;
  logic [  TIME_W-1:0] boundary_r;
  logic [  TIME_W-1:0] boundary_nxt;
  logic [  TIME_W-1:0] time_delta;
  logic [  TIME_W-1:0] boundary_delta;
  logic                time_step;
  logic                ms_tick;
  logic [    MS_W-1:0] ms_r;
  logic [    MS_W-1:0] ms_nxt;

  logic [WINDOW_W-1:0] window_count_r;
  logic [WINDOW_W-1:0] window_count_nxt;
  logic                window_full;
  logic                window_end;
  logic [ EPOCH_W-1:0] epoch_r;
  logic [ EPOCH_W-1:0] epoch_nxt;

  // millisecond clock
  // a backward step is a huge unsigned difference, so one compare catches both directions
  always_comb begin
    time_delta = i_time_ns - prev_time_r;
    boundary_delta = i_time_ns - boundary_r;
    time_step = anchored_r && (time_delta > STEP_LIMIT_NS);
    ms_tick = anchored_r && !time_step && ($signed(boundary_delta) >= 0);

    boundary_nxt = boundary_r;
    ms_nxt = ms_r;
    if (!anchored_r || time_step) begin
      boundary_nxt = i_time_ns + TIME_W'(NS_PER_MS);
    end else if (ms_tick) begin
      boundary_nxt = boundary_r + TIME_W'(NS_PER_MS);
      ms_nxt = ms_r + MS_W'(1);
    end
  end

  // window counter and epoch
  always_comb begin
    window_full = ({1'b0, window_count_r} + (WINDOW_W + 1)'(1)) >= {1'b0, i_window_ms};
    window_end = ms_tick && (window_full || i_mode_flip);

    window_count_nxt = window_count_r;
    epoch_nxt = epoch_r;
    if (window_end) begin
      window_count_nxt = '0;
      epoch_nxt = epoch_r + EPOCH_W'(1);
    end else if (ms_tick) begin
      window_count_nxt = window_count_r + WINDOW_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      anchored_r <= 1'b0;
      prev_time_r <= '0;
      boundary_r <= '0;
      ms_r <= '0;
      window_count_r <= '0;
      epoch_r <= '0;
    end else begin
      anchored_r <= 1'b1;
      prev_time_r <= i_time_ns;
      boundary_r <= boundary_nxt;
      ms_r <= ms_nxt;
      window_count_r <= window_count_nxt;
      epoch_r <= epoch_nxt;
    end
  end

  assign o_ms_tick = ms_tick;
  assign o_time_step = time_step;
  assign o_window_end = window_end;
  assign o_ms = ms_r;
  assign o_epoch = epoch_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_controls_known :
  assert property (!$isunknown({i_mode_flip, i_time_ns}));
  a_mode_flip_on_tick :
  assert property (i_mode_flip |-> ms_tick);
  a_ms_steps_by_one :
  assert property ((ms_nxt == ms_r) || (ms_nxt == ms_r + MS_W'(1)));
  a_epoch_on_tick :
  assert property ((epoch_nxt != epoch_r) |-> ms_tick && (epoch_nxt == epoch_r + EPOCH_W'(1)));
  a_window_in_tick :
  assert property (window_end |-> ms_tick);
  a_tick_not_step :
  assert property (!(ms_tick && time_step));
`endif

endmodule
