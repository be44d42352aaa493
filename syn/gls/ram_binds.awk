# =============================================================================
# ram_binds.awk : tag probe binds for a netlist's RAM wrappers
# =============================================================================

# The netlist keeps each variant of the one-port wrapper as a module named by
# a hash of its parameters, so the binds are written from the netlist.
/^module bdz_ram_1p/ {
  name = $2
  sub(/\(.*$/, "", name)
  addr_w = 0
  width = 0
}

name != "" && $1 == "input" && $3 == "i_addr;" {
  split($2, range, ":")
  addr_w = substr(range[1], 2) + 1
}

name != "" && $1 == "input" && $3 == "i_wdata;" {
  split($2, range, ":")
  width = substr(range[1], 2) + 1
}

name != "" && /^endmodule/ {
  if (addr_w > 0 && width > 0) {
    printf "bind %s bdz_ram_probe #(\n", name
    printf "    .DEPTH (%d),\n    .WIDTH (%d),\n    .ADDR_W(%d)\n", 2 ^ addr_w, width, addr_w
    printf ") u_probe (\n"
    printf "    .i_clk  (i_clk),\n    .i_en   (i_en),\n    .i_we   (i_we),\n"
    printf "    .i_addr (i_addr),\n    .i_wdata(i_wdata)\n);\n"
  }
  name = ""
}
