// =============================================================================
// bdz_cov_top.sv : top-level cover points of the test plan
// =============================================================================

module bdz_cov_top_points
  import bdz_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic [NUM_PORTS-1:0]                i_host_awvalid,
    input logic [NUM_PORTS-1:0]                o_host_awready,
    input logic [NUM_PORTS-1:0][  LEN_W-1:0]   i_host_awlen,
    input logic [NUM_PORTS-1:0][        1:0]   i_host_awburst,
    input logic [NUM_PORTS-1:0]                i_host_wvalid,
    input logic [NUM_PORTS-1:0]                o_host_wready,
    input logic [NUM_PORTS-1:0][ STRB_W-1:0]   i_host_wstrb,
    input logic [NUM_PORTS-1:0]                o_host_bvalid,
    input logic [NUM_PORTS-1:0]                i_host_bready,
    input logic [NUM_PORTS-1:0][        1:0]   o_host_bresp,
    input logic [NUM_PORTS-1:0]                i_host_arvalid,
    input logic [NUM_PORTS-1:0]                o_host_arready,
    input logic [NUM_PORTS-1:0][ ADDR_W-1:0]   i_host_araddr,
    input logic [NUM_PORTS-1:0][  LEN_W-1:0]   i_host_arlen,
    input logic [NUM_PORTS-1:0][        2:0]   i_host_arsize,
    input logic [NUM_PORTS-1:0][        1:0]   i_host_arburst,
    input logic [NUM_PORTS-1:0]                o_host_rvalid,
    input logic [NUM_PORTS-1:0]                i_host_rready,
    input logic [NUM_PORTS-1:0][        1:0]   o_host_rresp,
    input logic [NUM_PORTS-1:0]                o_host_rlast,
    input logic [  NUM_FAR-1:0]                o_far_wvalid,
    input logic [  NUM_FAR-1:0]                i_far_wready,
    input logic [  NUM_FAR-1:0]                o_far_wuser,
    input logic [  NUM_FAR-1:0]                i_far_bvalid,
    input logic [  NUM_FAR-1:0][        1:0]   i_far_bresp,
    input logic [  NUM_FAR-1:0]                i_far_rvalid,
    input logic [  NUM_FAR-1:0]                o_far_rready,
    input logic [  NUM_FAR-1:0][FAR_ID_W-1:0]  i_far_rid,
    input logic [  NUM_FAR-1:0]                i_far_rlast,
    input logic [  NUM_FAR-1:0][        1:0]   i_far_rresp,
    input logic [  NUM_FAR-1:0]                i_far_ruser,
    input logic                                i_apb_psel,
    input logic                                i_apb_penable,
    input logic                                i_apb_pwrite,
    input logic [APB_ADDR_W-1:0]               i_apb_paddr,
    input logic [APB_DATA_W-1:0]               i_apb_pwdata,
    input logic [APB_DATA_W/8-1:0]             i_apb_pstrb,
    input logic                                o_apb_pready,
    input logic                                o_apb_pslverr
);

  localparam logic [1:0] FIXED = 2'b00;
  localparam logic [1:0] WRAP = 2'b10;
  localparam logic [1:0] SLVERR = 2'b10;

  // Open bursts and far read interleaving
  logic [NUM_PORTS-1:0][15:0]        open_r;
  logic [  NUM_FAR-1:0]              far_mid_r;
  logic [  NUM_FAR-1:0][FAR_ID_W-1:0] far_id_r;
  logic                              traffic;
  logic                              apb_write;

  /*verilator coverage_off*/
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!i_rst_n) begin
        open_r[p] <= '0;
      end else begin
        open_r[p] <= open_r[p] + 16'(i_host_arvalid[p] && o_host_arready[p])
                   + 16'(i_host_awvalid[p] && o_host_awready[p])
                   - 16'(o_host_rvalid[p] && i_host_rready[p] && o_host_rlast[p])
                   - 16'(o_host_bvalid[p] && i_host_bready[p]);
      end
    end
    for (int f = 0; f < NUM_FAR; f++) begin
      if (i_far_rvalid[f] && o_far_rready[f]) begin
        far_mid_r[f] <= !i_far_rlast[f];
        far_id_r[f]  <= i_far_rid[f];
      end
    end
  end
  /*verilator coverage_on*/

  assign traffic   = (open_r != '0);
  assign apb_write = i_apb_psel && i_apb_penable && i_apb_pwrite && o_apb_pready && !o_apb_pslverr;

`define BDZ_ANY_PORT(name, expr) \
  c_``name: cover property (@(posedge i_clk) disable iff (!i_rst_n) \
      (expr[0]) || (expr[1]) || (expr[2]) || (expr[3]));

  // Host bursts
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic wrap_twice;
    logic fixed_read;
    logic fixed_write;
    logic zero_strobe;
    logic read_error;
    logic write_error;
    assign wrap_twice = i_host_arvalid[p] && o_host_arready[p] && (i_host_arburst[p] == WRAP)
        && ((LEN_W'(1) + i_host_arlen[p]) << i_host_arsize[p] >= 128) && (i_host_araddr[p][5:0] != '0);
    assign fixed_read = i_host_arvalid[p] && o_host_arready[p] && (i_host_arburst[p] == FIXED)
        && (i_host_arlen[p] != '0);
    assign fixed_write = i_host_awvalid[p] && o_host_awready[p] && (i_host_awburst[p] == FIXED)
        && (i_host_awlen[p] != '0);
    assign zero_strobe = i_host_wvalid[p] && o_host_wready[p] && (i_host_wstrb[p] == '0);
    assign read_error = o_host_rvalid[p] && i_host_rready[p] && (o_host_rresp[p] == SLVERR);
    assign write_error = o_host_bvalid[p] && i_host_bready[p] && (o_host_bresp[p] == SLVERR);
  end

  `BDZ_ANY_PORT(wrap_meets_sector_twice, {g_port[3].wrap_twice, g_port[2].wrap_twice, g_port[1].wrap_twice, g_port[0].wrap_twice})
  `BDZ_ANY_PORT(fixed_read, {g_port[3].fixed_read, g_port[2].fixed_read, g_port[1].fixed_read, g_port[0].fixed_read})
  `BDZ_ANY_PORT(fixed_write, {g_port[3].fixed_write, g_port[2].fixed_write, g_port[1].fixed_write, g_port[0].fixed_write})
  `BDZ_ANY_PORT(zero_strobe_beat, {g_port[3].zero_strobe, g_port[2].zero_strobe, g_port[1].zero_strobe, g_port[0].zero_strobe})
  `BDZ_ANY_PORT(host_read_slverr, {g_port[3].read_error, g_port[2].read_error, g_port[1].read_error, g_port[0].read_error})
  `BDZ_ANY_PORT(host_write_slverr, {g_port[3].write_error, g_port[2].write_error, g_port[1].write_error, g_port[0].write_error})

`undef BDZ_ANY_PORT

  // Far ports
  c_far_r_interleaved: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_far_rvalid[0] && far_mid_r[0] && (i_far_rid[0] != far_id_r[0]))
      || (i_far_rvalid[1] && far_mid_r[1] && (i_far_rid[1] != far_id_r[1])));
  c_far_r_error: cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_far_rvalid & o_far_rready & {i_far_rresp[1][1], i_far_rresp[0][1]}));
  c_far_r_poison: cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_far_rvalid & o_far_rready & i_far_ruser));
  c_far_w_poison: cover property (@(posedge i_clk) disable iff (!i_rst_n) |(o_far_wvalid & i_far_wready & o_far_wuser));
  c_far_b_error: cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_far_bvalid & {i_far_bresp[1][1], i_far_bresp[0][1]}));

  // Maintenance and way power under traffic
  c_clean_whole_traffic: cover property (@(posedge i_clk) disable iff (!i_rst_n) traffic && apb_write && (i_apb_paddr == 12'h040) && (i_apb_pwdata[2:0] == 3'b001));
  c_clean_inv_whole_traffic: cover property (@(posedge i_clk) disable iff (!i_rst_n) traffic && apb_write && (i_apb_paddr == 12'h040) && (i_apb_pwdata[2:0] == 3'b011));
  c_clean_range_traffic: cover property (@(posedge i_clk) disable iff (!i_rst_n) traffic && apb_write && (i_apb_paddr == 12'h040) && (i_apb_pwdata[2:0] == 3'b101));
  c_clean_inv_range_traffic: cover property (@(posedge i_clk) disable iff (!i_rst_n) traffic && apb_write && (i_apb_paddr == 12'h040) && (i_apb_pwdata[2:0] == 3'b111));
  c_ways_two_traffic: cover property (@(posedge i_clk) disable iff (!i_rst_n) traffic && apb_write && (i_apb_paddr == 12'h060) && i_apb_pstrb[0] && (i_apb_pwdata[2:0] == 3'd2));
  c_ways_one_traffic: cover property (@(posedge i_clk) disable iff (!i_rst_n) traffic && apb_write && (i_apb_paddr == 12'h060) && i_apb_pstrb[0] && (i_apb_pwdata[2:0] == 3'd1));
  c_ways_four_traffic: cover property (@(posedge i_clk) disable iff (!i_rst_n) traffic && apb_write && (i_apb_paddr == 12'h060) && i_apb_pstrb[0] && (i_apb_pwdata[2:0] == 3'd4));

  // Reset with bursts open
  c_reset_bursts_open: cover property (@(posedge i_clk) !i_rst_n && traffic);

endmodule

bind bdz_top bdz_cov_top_points u_cov_points (.*);
