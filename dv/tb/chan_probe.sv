// =============================================================================
// chan_probe.sv : request and command monitor of each channel scheduler
// =============================================================================

module bdz_chan_probe
  import bdz_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_req_valid,
    input logic              i_req_ready,
    input creq_t             i_req,
    input logic              i_rsp_valid,
    input logic              i_rsp_ready,
    input logic [ CMD_W-1:0] i_cmd,
    input logic [BANK_W-1:0] i_bank,
    input logic [ ROW_W-1:0] i_row,
    input logic [ COL_W-1:0] i_col
);

  import "DPI-C" function int bdz_chan_probe_attach(input string path);

  import "DPI-C" function void bdz_chan_probe_event(
    input int handle,
    input int kind,
    input int write,
    input int bank,
    input int row,
    input int col
  );

  // event kinds, as numbered in chan_probe.h
  localparam int EVENT_COMMAND = 0;
  localparam int EVENT_REQUEST = 1;
  localparam int EVENT_REFUSED = 2;
  localparam int EVENT_BEAT    = 3;

  int handle;

  initial handle = bdz_chan_probe_attach($sformatf("%m"));

  // The command of this edge is reported ahead of the request taken at it
  always @(posedge i_clk) begin
    if (handle >= 0 && i_rst_n) begin
      if (i_cmd != '0) begin
        bdz_chan_probe_event(handle, EVENT_COMMAND, int'(i_cmd), int'(i_bank), int'(i_row),
                             int'(i_col));
      end
      if (i_req_valid && i_req_ready) begin
        bdz_chan_probe_event(handle, EVENT_REQUEST, int'(i_req.write), int'(i_req.bank),
                             int'(i_req.row), int'(i_req.col));
      end
      if (i_rsp_valid) begin
        bdz_chan_probe_event(handle, i_rsp_ready ? EVENT_BEAT : EVENT_REFUSED, 0, 0, 0, 0);
      end
    end
  end

endmodule

bind bdz_chan_sched bdz_chan_probe u_chan_probe (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_req_valid(i_req_valid),
    .i_req_ready(o_req_ready),
    .i_req      (i_req),
    .i_rsp_valid(o_rsp_valid),
    .i_rsp_ready(i_rsp_ready),
    .i_cmd      (o_dram_cmd),
    .i_bank     (o_dram_bank),
    .i_row      (o_dram_row),
    .i_col      (o_dram_col)
);
