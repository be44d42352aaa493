// =============================================================================
// bdz_regs_inject.sv : tag and near error injection arming
// =============================================================================

module bdz_regs_inject
  import bdz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // register writes and their fields
    input logic              i_tag_write,
    input logic              i_near_write,
    input logic              i_near_fire,
    input logic              i_arm,
    input logic [CHAN_W-1:0] i_target,
    input logic              i_double,

    // register images
    output logic [31:0] o_tag_image,
    output logic [31:0] o_near_image,

    // tag arm level, near pulses
    output logic [  NUM_SLICES-1:0] o_tag_inj_valid,
    output logic                    o_tag_inj_double,
    input  logic [  NUM_SLICES-1:0] i_tag_inj_done,
    output logic [NUM_CHANNELS-1:0] o_data_inj_valid,
    output logic                    o_data_inj_double,
    input  logic [NUM_CHANNELS-1:0] i_chan_wr
);

  logic                    tag_arm_r;
  logic                    tag_slice_r;
  logic                    tag_double_r;
  logic [  NUM_SLICES-1:0] tag_level_r;
  logic                    tag_guard_r;
  logic                    near_arm_r;
  logic [      CHAN_W-1:0] near_chan_r;
  logic                    near_double_r;
  logic [NUM_CHANNELS-1:0] near_pulse_r;
  logic [      CHAN_W-1:0] near_armed_chan_r;
  logic                    near_guard_r;
  logic                    tag_applied;
  logic                    tag_arm_nxt;
  logic                    near_applied;

  // Every write drops the slices' arm level for one cycle, so a slice holds
  // at most the injection of the last write. A write reported in the cycle
  // after the write was corrupted under the older setting.
  assign tag_applied = i_tag_inj_done[tag_slice_r] && !tag_guard_r;
  assign tag_arm_nxt = i_tag_write ? i_arm : (tag_arm_r && !tag_applied);

  // The channel takes a pulse for the next WR it decides after the pulse
  // cycle and reports that WR one cycle later, so WR events in the pulse
  // cycle and the one after it belong to earlier commands.
  assign near_applied = near_arm_r && !(|near_pulse_r) && !near_guard_r
      && i_chan_wr[near_armed_chan_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_arm_r         <= 1'b0;
      tag_slice_r       <= 1'b0;
      tag_double_r      <= 1'b0;
      tag_level_r       <= '0;
      tag_guard_r       <= 1'b0;
      near_arm_r        <= 1'b0;
      near_chan_r       <= '0;
      near_double_r     <= 1'b0;
      near_pulse_r      <= '0;
      near_armed_chan_r <= '0;
      near_guard_r      <= 1'b0;
    end else begin
      tag_level_r <= (!i_tag_write && tag_arm_nxt) ? (NUM_SLICES'(1) << tag_slice_r) : '0;
      tag_guard_r <= i_tag_write;
      near_pulse_r <= i_near_fire ? (NUM_CHANNELS'(1) << i_target) : '0;
      near_guard_r <= |near_pulse_r;

      // arm drops when the armed slice writes the corrupted entry
      tag_arm_r <= tag_arm_nxt;
      if (i_tag_write) begin
        tag_slice_r  <= i_target[0];
        tag_double_r <= i_double;
      end

      if (i_near_write) begin
        near_arm_r    <= i_arm;
        near_chan_r   <= i_target;
        near_double_r <= i_double;
      end else if (near_applied) begin
        near_arm_r <= 1'b0;
      end

      if (i_near_fire) begin
        near_armed_chan_r <= i_target;
      end
    end
  end

  assign o_tag_image       = {23'd0, tag_double_r, 3'd0, tag_slice_r, 3'd0, tag_arm_r};
  assign o_near_image      = {23'd0, near_double_r, 2'd0, near_chan_r, 3'd0, near_arm_r};

  assign o_tag_inj_valid   = tag_level_r;
  assign o_tag_inj_double  = tag_double_r;
  assign o_data_inj_valid  = near_pulse_r;
  assign o_data_inj_double = near_double_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_tag_inj_valid));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_tag_inj_valid != '0) |-> tag_arm_r && o_tag_inj_valid[tag_slice_r]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_data_inj_valid));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_near_fire |-> i_near_write);
`endif

endmodule
