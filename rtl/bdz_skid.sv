// =============================================================================
// bdz_skid.sv : full-rate valid/ready register slice
// =============================================================================

module bdz_skid #(
    parameter int WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_data_r;
  logic             take_in;
  logic             give_out;

  assign take_in  = i_valid && !skid_valid_r;
  assign give_out = out_valid_r && i_ready;

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (!out_valid_r || give_out) begin
        out_valid_r  <= take_in || skid_valid_r;
        skid_valid_r <= 1'b0;
      end else if (take_in) begin
        skid_valid_r <= 1'b1;
      end
    end
  end

  // Data
  always_ff @(posedge i_clk) begin
    if (!out_valid_r || give_out) begin
      out_data_r <= skid_valid_r ? skid_data_r : i_data;
    end
    if (take_in && out_valid_r && !give_out) begin
      skid_data_r <= i_data;
    end
  end

  assign o_ready = !skid_valid_r;
  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready) |=> (o_valid && $stable(
      o_data
  )));

  a_skid_implies_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r);
`endif

endmodule
