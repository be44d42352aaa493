// =============================================================================
// bdz_router_rsp.sv : response network from slices to host ports
// =============================================================================

module bdz_router_rsp
  import bdz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // read beats, two lanes per slice
    input  logic   [NUM_SLICES-1:0][1:0] i_rsp_valid,
    output logic   [NUM_SLICES-1:0][1:0] o_rsp_ready,
    input  rbeat_t [NUM_SLICES-1:0][1:0] i_rsp,

    // write sectors past lookup, one lane per slice
    input logic   [NUM_SLICES-1:0] i_wdone_valid,
    input wdone_t [NUM_SLICES-1:0] i_wdone,

    // to the host ports, up to two beats each
    output logic   [NUM_PORTS-1:0][           1:0] o_rbeat_valid,
    output rbeat_t [NUM_PORTS-1:0][           1:0] o_rbeat,
    output logic   [NUM_PORTS-1:0][NUM_SLICES-1:0] o_wdone_valid,
    output wdone_t [NUM_PORTS-1:0][NUM_SLICES-1:0] o_wdone
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  localparam int LANES = 2 * NUM_SLICES;
  localparam int LANE_W = $clog2(LANES);

  logic   [     LANES-1:0]                 lane_valid;
  rbeat_t [     LANES-1:0]                 lane_beat;
  logic   [ NUM_PORTS-1:0][     LANES-1:0] want;
  logic   [ NUM_PORTS-1:0][     LANES-1:0] grant;
  logic   [ NUM_PORTS-1:0][    LANE_W-1:0] unused_grant_idx;
  logic   [ NUM_PORTS-1:0]                 any;
  logic   [ NUM_PORTS-1:0][     LANES-1:0] rest;
  logic   [ NUM_PORTS-1:0][     LANES-1:0] second;
  logic   [ NUM_PORTS-1:0][    LANE_W-1:0] unused_second_idx;
  logic   [ NUM_PORTS-1:0]                 any_second;
  logic   [     LANES-1:0]                 lane_ready;
  logic   [ NUM_PORTS-1:0]                 beat_valid_r;
  rbeat_t [ NUM_PORTS-1:0]                 beat_r;
  logic   [ NUM_PORTS-1:0]                 second_valid_r;
  rbeat_t [ NUM_PORTS-1:0]                 second_r;
  rbeat_t [ NUM_PORTS-1:0]                 first_beat;
  rbeat_t [ NUM_PORTS-1:0]                 second_beat;
  logic   [ NUM_PORTS-1:0][NUM_SLICES-1:0] wdone_valid_r;
  wdone_t [NUM_SLICES-1:0]                 wdone_r;

  assign lane_valid = i_rsp_valid;
  assign lane_beat  = i_rsp;

  // ===========================================================================
  // Read beats
  // ===========================================================================

  // Each port takes up to two beats per cycle. The second arbiter sees the
  // lanes the first one left, and a lane only ever targets one port.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    always_comb begin
      for (int l = 0; l < LANES; l++) begin
        want[p][l] = lane_valid[l] && (lane_beat[l].port == PORT_W'(p));
      end
    end

    assign any[p]        = |want[p];
    assign rest[p]       = want[p] & ~grant[p];
    assign any_second[p] = |rest[p];

    bdz_rr_arb #(
        .N(LANES)
    ) u_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (want[p]),
        .i_ack      (any[p]),
        .o_grant    (grant[p]),
        .o_grant_idx(unused_grant_idx[p])
    );

    bdz_rr_arb #(
        .N(LANES)
    ) u_arb_second (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (rest[p]),
        .i_ack      (any_second[p]),
        .o_grant    (second[p]),
        .o_grant_idx(unused_second_idx[p])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        beat_valid_r[p] <= 1'b0;
      end else begin
        beat_valid_r[p] <= any[p];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        second_valid_r[p] <= 1'b0;
      end else begin
        second_valid_r[p] <= any_second[p];
      end
    end

    // The beats are picked by one-hot AND-OR and loaded every cycle, so the
    // grants reach no index decode and no enable.
    always_comb begin
      first_beat[p]  = '0;
      second_beat[p] = '0;
      for (int l = 0; l < LANES; l++) begin
        if (grant[p][l]) first_beat[p] = first_beat[p] | lane_beat[l];
        if (second[p][l]) second_beat[p] = second_beat[p] | lane_beat[l];
      end
    end

    always_ff @(posedge i_clk) begin
      beat_r[p]   <= first_beat[p];
      second_r[p] <= second_beat[p];
    end

    assign o_rbeat_valid[p] = {second_valid_r[p], beat_valid_r[p]};
    assign o_rbeat[p]       = {second_r[p], beat_r[p]};
  end

  always_comb begin
    lane_ready = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      lane_ready = lane_ready | grant[p] | second[p];
    end
  end

  assign o_rsp_ready = lane_ready;

  // ===========================================================================
  // Write completions
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wdone_valid_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int s = 0; s < NUM_SLICES; s++) begin
          wdone_valid_r[p][s] <= i_wdone_valid[s] && (i_wdone[s].port == PORT_W'(p));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    wdone_r <= i_wdone;
  end

  assign o_wdone_valid = wdone_valid_r;
  assign o_wdone       = {NUM_PORTS{wdone_r}};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar l = 0; l < LANES; l++) begin : g_lane_check
    logic [NUM_PORTS-1:0] takers;
    always_comb begin
      for (int p = 0; p < NUM_PORTS; p++) takers[p] = grant[p][l] || second[p][l];
    end

    a_one_port_per_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(takers));

    a_lane_stable :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        (lane_valid[l] && !lane_ready[l]) |=> (lane_valid[l] && $stable(
        lane_beat[l]
    )));
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    a_one_beat_per_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant[p]));

    a_second_distinct :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        second[p]
    ) && ((grant[p] & second[p]) == '0));

    a_second_after_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) any_second[p] |-> any[p]);

    a_distinct_beats :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (beat_valid_r[p] && second_valid_r[p]) |->
        ({beat_r[p].rslot, beat_r[p].beat} != {second_r[p].rslot, second_r[p].beat}));
  end
`endif

endmodule
