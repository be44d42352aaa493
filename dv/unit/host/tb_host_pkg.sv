// =============================================================================
// tb_host_pkg.sv : burst geometry and records of the host port test
// =============================================================================

package tb_host_pkg;
  import bdz_pkg::*;

  // ===========================================================================
  // Host commands
  // ===========================================================================

  class axi_command;
    logic [   ID_W-1:0] id;
    logic [ ADDR_W-1:0] addr;
    logic [  LEN_W-1:0] len;
    logic [        2:0] size;
    logic [        1:0] burst;
    logic               lock;
    logic [CACHE_W-1:0] cache;
    logic [ PART_W-1:0] user;

    // responses of this burst are withheld by the router until released
    bit                 hold;

    // cycles that AW waits after reaching the head, while W may run ahead
    int                 aw_delay;

    // write beats in order
    logic [ DATA_W-1:0] wdata    [$];
    logic [ STRB_W-1:0] wstrb    [$];
    bit                 wlast    [$];
  endclass

  // ===========================================================================
  // Beat and sector layout of one burst
  // ===========================================================================

  class burst_shape;
    logic [ ADDR_W-1:0] beat_addr  [$];
    int                 lane_low   [$];
    int                 lane_high  [$];
    int                 beat_sector[$];
    logic [SADDR_W-1:0] sector_addr[$];

    // A size above 5 counts as 5, reserved bursts and WRAP of an illegal
    // length run as INCR, and INCR wraps inside its 4 KiB page, as the
    // specification handles these unusual requests.
    function new(logic [ADDR_W-1:0] addr, int len, int size_code, int burst_code);
      int                size;
      int                bytes;
      int                beats;
      int                kind;
      int                total;
      logic [ADDR_W-1:0] aligned;
      logic [ADDR_W-1:0] wrap_base;
      logic [ADDR_W-1:0] beat;
      int                wrap_offset;
      logic [       4:0] size_lane;

      size  = (size_code > 5) ? 5 : size_code;
      bytes = 1 << size;
      beats = len + 1;
      kind  = burst_code;
      if (kind == 3) kind = 1;
      if (kind == 2 && !(beats == 2 || beats == 4 || beats == 8 || beats == 16)) kind = 1;
      aligned   = addr & ~ADDR_W'(bytes - 1);
      total     = bytes * beats;
      wrap_base = addr & ~ADDR_W'(total - 1);

      for (int b = 0; b < beats; b++) begin
        if (kind == 0 || b == 0) begin
          beat = addr;
        end else if (kind == 1) begin
          beat = {addr[ADDR_W-1:12], 12'(aligned[11:0] + 12'(b * bytes))};
        end else begin
          wrap_offset = (int'(aligned - wrap_base) + b * bytes) % total;
          beat        = wrap_base + ADDR_W'(wrap_offset);
        end
        beat_addr.push_back(beat);
        lane_low.push_back(int'(beat[4:0]));
        size_lane = beat[4:0] & 5'(~(bytes - 1));
        lane_high.push_back(int'(size_lane) + bytes - 1);
        if (b == 0 || beat[ADDR_W-1:6] != beat_addr[b-1][ADDR_W-1:6]) begin
          sector_addr.push_back(beat[ADDR_W-1:6]);
        end
        beat_sector.push_back(sector_addr.size() - 1);
      end
    endfunction

    function int beats();
      return beat_addr.size();
    endfunction

    function int sectors();
      return sector_addr.size();
    endfunction
  endclass

  // ===========================================================================
  // Outstanding bursts
  // ===========================================================================

  class read_burst;
    int unsigned                   serial;
    axi_command                    command;
    burst_shape                    shape;
    logic        [SECTOR_BITS-1:0] sector_data    [$];
    bit                            sector_err     [$];
    bit          [            1:0] sector_returned[$];
    int                            next_beat;
    longint                        start_cycle;

    function new(int unsigned serial_in, axi_command command_in, longint now);
      serial      = serial_in;
      command     = command_in;
      shape       = new(command.addr, int'(command.len), int'(command.size), int'(command.burst));
      next_beat   = 0;
      start_cycle = now;
      for (int k = 0; k < shape.sectors(); k++) begin
        sector_data.push_back('0);
        sector_err.push_back(1'b0);
        sector_returned.push_back(2'b00);
      end
    endfunction

    // R beats of sector k not yet taken by the host
    function int beats_left(int k);
      int count = 0;
      for (int b = next_beat; b < shape.beats(); b++) begin
        if (shape.beat_sector[b] == k) count++;
      end
      return count;
    endfunction
  endclass

  class write_burst;
    int unsigned                     serial;
    axi_command                      command;
    burst_shape                      shape;
    logic        [  SECTOR_BITS-1:0] sector_data    [$];
    logic        [SECTOR_STRB_W-1:0] sector_strb    [$];
    bit                              sector_sent    [$];
    bit                              sector_done    [$];
    int                              beats_taken;
    int                              sectors_closed;
    int                              wtag;
    bit                              err;
    longint                          start_cycle;

    function new(int unsigned serial_in, axi_command command_in, longint now);
      serial = serial_in;
      command = command_in;
      shape = new(command.addr, int'(command.len), int'(command.size), int'(command.burst));
      beats_taken = 0;
      sectors_closed = 0;
      wtag = -1;
      err = 1'b0;
      start_cycle = now;
      for (int k = 0; k < shape.sectors(); k++) begin
        sector_data.push_back('0);
        sector_strb.push_back('0);
        sector_sent.push_back(1'b0);
        sector_done.push_back(1'b0);
      end
    endfunction

    // Later beats win on shared bytes, and strobes outside the active lanes
    // are dropped. Returns the sector that the beat closed, or -1.
    function int take_beat(logic [DATA_W-1:0] data, logic [STRB_W-1:0] strb);
      int b;
      int k;
      int half;
      b    = beats_taken;
      k    = shape.beat_sector[b];
      half = int'(shape.beat_addr[b][5]);
      for (int lane = shape.lane_low[b]; lane <= shape.lane_high[b]; lane++) begin
        if (strb[lane]) begin
          sector_strb[k][half*STRB_W+lane] = 1'b1;
          sector_data[k][(half*STRB_W+lane)*8+:8] = data[lane*8+:8];
        end
      end
      beats_taken++;
      if (beats_taken == shape.beats() || shape.beat_sector[beats_taken] != k) begin
        sectors_closed++;
        return k;
      end
      return -1;
    endfunction

    // every sector is past its lookup, or carried no strobe
    function bit complete();
      if (beats_taken != shape.beats()) return 1'b0;
      for (int k = 0; k < shape.sectors(); k++) begin
        if (!sector_done[k] && (sector_sent[k] || sector_strb[k] != '0)) return 1'b0;
      end
      return 1'b1;
    endfunction

    // the port still needs wtag for this burst
    function bit tag_live();
      if (beats_taken != shape.beats()) return 1'b1;
      for (int k = 0; k < shape.sectors(); k++) begin
        if (sector_sent[k] && !sector_done[k]) return 1'b1;
        if (!sector_sent[k] && sector_strb[k] != '0) return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  // one read beat or write completion the router still owes
  class pending_beat;
    read_burst burst;
    int        sector;
    int        beat;
    int        rslot;
    longint    due;
  endclass

  class pending_done;
    write_burst burst;
    int         sector;
    bit         err;
    longint     due;
  endclass

endpackage
