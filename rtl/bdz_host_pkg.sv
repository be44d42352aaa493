// =============================================================================
// bdz_host_pkg.sv : host port burst arithmetic
// =============================================================================

package bdz_host_pkg;

  import bdz_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int PAGE_W = 12;
  localparam int WRAP_MASK_W = 9;
  localparam int SIZE_MAX = 5;
  localparam int SECT_COUNT_W = 8;
  localparam int SECT_PAGE_W = PAGE_W - 6;
  localparam int BURSTS = 32;
  localparam int BURST_W = 5;
  localparam int COUNT_W = 6;
  localparam int RSLOTS = 128;
  localparam int RING_W = RSLOT_W + 1;
  localparam int RBEATS = RSLOTS * BEATS;
  localparam int RBEAT_W = RSLOT_W + 1;

  // ===========================================================================
  // Normalized burst
  // ===========================================================================

  // A WRAP burst with an illegal length and the reserved burst code are
  // handled as INCR, and AxSIZE above the bus width as the bus width, so the
  // splitter and the return side always walk the same sectors.
  typedef struct packed {
    logic [1:0]             burst;
    logic [2:0]             size;
    logic [WRAP_MASK_W-1:0] wrap_mask;
  } beat_mode_t;

  function automatic beat_mode_t beat_mode(input logic [1:0] burst, input logic [2:0] size,
                                           input logic [LEN_W-1:0] len);
    beat_mode_t       mode;
    logic       [2:0] size_clamped;
    logic             wrap_ok;
    logic       [9:0] region;

    size_clamped = (size > 3'(SIZE_MAX)) ? 3'(SIZE_MAX) : size;
    wrap_ok      = (burst == BURST_WRAP) &&
                   ((len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15));
    region = (10'(len[3:0]) + 10'd1) << size_clamped;

    mode.size = size_clamped;
    mode.burst = (burst == BURST_FIXED) ? BURST_FIXED : (wrap_ok ? BURST_WRAP : BURST_INCR);
    mode.wrap_mask = wrap_ok ? WRAP_MASK_W'(region - 10'd1) : '0;
    return mode;
  endfunction

  // ===========================================================================
  // Beat address walk
  // ===========================================================================

  // Addresses stay inside their 4 KiB page; AXI forbids an INCR burst that
  // crosses one, and wrapping keeps both walks consistent if a manager does.
  function automatic logic [PAGE_W-1:0] beat_next(input logic [PAGE_W-1:0] addr,
                                                  input beat_mode_t mode);
    logic [PAGE_W-1:0] step;
    logic [PAGE_W-1:0] aligned;
    logic [PAGE_W-1:0] incr;
    logic [PAGE_W-1:0] wrap_mask;

    step      = PAGE_W'(1) << mode.size;
    aligned   = addr & ~(step - PAGE_W'(1));
    incr      = aligned + step;
    wrap_mask = PAGE_W'(mode.wrap_mask);

    case (mode.burst)
      BURST_FIXED: return addr;
      BURST_WRAP:  return (addr & ~wrap_mask) | (incr & wrap_mask);
      default:     return incr;
    endcase
  endfunction

  // ===========================================================================
  // Sector walk
  // ===========================================================================

  // Sectors in the order the beats first touch them; a sector left and entered
  // again is counted again
  function automatic logic [SECT_COUNT_W-1:0] sector_count(
      input logic [PAGE_W-1:0] addr, input beat_mode_t mode, input logic [LEN_W-1:0] len);
    logic [      PAGE_W-1:0] step;
    logic [      PAGE_W-1:0] aligned;
    logic [SECT_COUNT_W-1:0] last_sector;
    logic [SECT_COUNT_W-1:0] first_sector;
    logic [SECT_COUNT_W-1:0] wrap_sectors;

    step         = PAGE_W'(1) << mode.size;
    aligned      = addr & ~(step - PAGE_W'(1));
    last_sector  = SECT_COUNT_W'(((PAGE_W + 2)'(aligned) + ((PAGE_W + 2)'(len) << mode.size)) >> 6);
    first_sector = SECT_COUNT_W'(addr[PAGE_W-1:6]);
    wrap_sectors = SECT_COUNT_W'(mode.wrap_mask[WRAP_MASK_W-1:6]) + SECT_COUNT_W'(1);

    case (mode.burst)
      BURST_FIXED: return SECT_COUNT_W'(1);
      BURST_WRAP: begin
        if (mode.wrap_mask[WRAP_MASK_W-1:6] == '0) return SECT_COUNT_W'(1);
        return wrap_sectors + SECT_COUNT_W'(aligned[5:0] != '0);
      end
      default: return last_sector - first_sector + SECT_COUNT_W'(1);
    endcase
  endfunction

  // sector bits that advance inside the page (all of them, or the wrap region)
  function automatic logic [SECT_PAGE_W-1:0] sector_wrap(
      input logic [1:0] burst, input logic [WRAP_MASK_W-7:0] wrap_sectors);
    if (burst == BURST_WRAP) return SECT_PAGE_W'(wrap_sectors);
    return '1;
  endfunction

  function automatic logic [SADDR_W-1:0] sector_next(input logic [SADDR_W-1:0] saddr,
                                                     input logic [SECT_PAGE_W-1:0] wrap);
    logic [SECT_PAGE_W-1:0] low;
    logic [SECT_PAGE_W-1:0] incr;
    low  = saddr[SECT_PAGE_W-1:0];
    incr = low + SECT_PAGE_W'(1);
    return {saddr[SADDR_W-1:SECT_PAGE_W], (low & ~wrap) | (incr & wrap)};
  endfunction

  // ===========================================================================
  // Byte lanes of one beat
  // ===========================================================================

  function automatic logic [STRB_W-1:0] lane_mask(input logic [4:0] addr, input logic [2:0] size);
    logic [       5:0] low;
    logic [       5:0] high;
    logic [STRB_W-1:0] mask;
    low  = {1'b0, addr};
    high = {1'b0, addr & ~((5'd1 << size) - 5'd1)} + (6'd1 << size);
    for (int i = 0; i < STRB_W; i++) begin
      mask[i] = (6'(i) >= low) && (6'(i) < high);
    end
    return mask;
  endfunction

endpackage
