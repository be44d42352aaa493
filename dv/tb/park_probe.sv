// =============================================================================
// park_probe.sv : maintenance park and eviction credit monitor
// =============================================================================

module bdz_park_probe (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_park,
    input logic i_park_retire,
    input logic i_retire_pop,
    input logic i_evict_credit
);

  import "DPI-C" function int bdz_probe_attach_park(input string path);

  import "DPI-C" function void bdz_probe_park(
    input int handle,
    input int parked,
    input int cancelled,
    input int passed,
    input int credit
  );

  int handle;

  initial handle = bdz_probe_attach_park($sformatf("%m"));

  always @(posedge i_clk) begin
    if (handle >= 0 && i_rst_n && (i_park || i_park_retire || i_evict_credit)) begin
      bdz_probe_park(handle, int'(i_park), int'(i_park_retire && !i_retire_pop),
                     int'(i_park_retire && i_retire_pop), int'(i_evict_credit));
    end
  end

endmodule

bind bdz_tag_pipe bdz_park_probe u_park_probe (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_park        (e_park_push),
    .i_park_retire (e_park_retire),
    .i_retire_pop  (e_retry_retire_pop),
    .i_evict_credit(i_evict_credit)
);
