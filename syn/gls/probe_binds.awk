# =============================================================================
# probe_binds.awk : monitor binds for a netlist's kept modules
# =============================================================================

# The netlist keeps the one-port RAM wrapper and the tag update buffer as
# modules, each variant named by a hash of its parameters, so the binds are
# written from the netlist. A module that keeps its own name already takes
# the binds of the probe file. Every port a monitor needs must be there, and
# the widths of the update buffer's write port are checked in simulation.
function need(port, bits) {
  if (!(port in width)) {
    printf "%s has no port %s\n", name, port > "/dev/stderr"
    failed = 1
  } else if (bits && width[port] != bits) {
    printf "%s port %s has %d bits, not %d\n", name, port, width[port], bits > "/dev/stderr"
    failed = 1
  }
}

/^module (bdz_ram_1p|bdz_tag_ubuf)/ {
  name = $2
  sub(/\(.*$/, "", name)
  split("", width)
}

name != "" && ($1 == "input" || $1 == "output") {
  port = $NF
  sub(/;$/, "", port)
  if (NF == 2) {
    width[port] = 1
  } else {
    split($2, range, ":")
    width[port] = substr(range[1], 2) - range[2] + 1
  }
}

# RAM wrapper
name ~ /^bdz_ram_1p/ && /^endmodule/ {
  need("i_clk", 1)
  need("i_en", 1)
  need("i_we", 1)
  need("i_addr", 0)
  need("i_wdata", 0)
  if (!failed && name != "bdz_ram_1p") {
    printf "bind %s bdz_ram_probe #(\n", name
    printf "    .DEPTH (%d),\n", 2 ^ width["i_addr"]
    printf "    .WIDTH (%d),\n", width["i_wdata"]
    printf "    .ADDR_W(%d)\n", width["i_addr"]
    printf ") u_probe (\n"
    printf "    .i_clk  (i_clk),\n    .i_en   (i_en),\n    .i_we   (i_we),\n"
    printf "    .i_addr (i_addr),\n    .i_wdata(i_wdata)\n);\n"
  }
  name = ""
}

# Update buffer
name ~ /^bdz_tag_ubuf/ && /^endmodule/ {
  need("i_clk", 1)
  need("i_rst_n", 1)
  need("i_wr_valid", 1)
  need("i_wr_set", 0)
  need("i_wr_way", 0)
  need("i_wr_entry", 0)
  need("i_wr_init", 1)
  need("i_wr_maint", 1)
  if (!failed) {
    printf "bind %s bdz_ubuf_port_check #(\n", name
    printf "    .SET_BITS  (%d),\n", width["i_wr_set"]
    printf "    .WAY_BITS  (%d),\n", width["i_wr_way"]
    printf "    .ENTRY_BITS(%d)\n", width["i_wr_entry"]
    printf ") u_port_check ();\n"
  }
  if (!failed && name != "bdz_tag_ubuf") {
    printf "bind %s bdz_tag_write_probe u_write_probe (\n", name
    printf "    .i_clk     (i_clk),\n    .i_rst_n   (i_rst_n),\n"
    printf "    .i_wr_valid(i_wr_valid),\n    .i_wr_set  (i_wr_set),\n"
    printf "    .i_wr_way  (i_wr_way),\n    .i_wr_entry(i_wr_entry),\n"
    printf "    .i_wr_init (i_wr_init),\n    .i_wr_maint(i_wr_maint)\n);\n"
  }
  name = ""
}

END {
  exit failed
}
