// amp_tokbuf_pkg: the block-close taper of the token buffer (compression algorithm page,
// "Blocks", taper zones): the zone bounds counted back from a segment's last byte, the zone
// widths, and the zone state a segment starts with. No logic of its own; no latency.
package amp_tokbuf_pkg;
  import amp_pkg::*;

  // A token whose first byte is u bytes before the segment's last byte is in zone 0 for
  // u < TAPER_Z0, 1 for u < TAPER_Z1, 2 for u < TAPER_Z2, and 3 + ((u - TAPER_Z2) >> TAPER_SHIFT)
  // otherwise. Zones descend along the segment; a block holds tokens of one zone only.
  localparam int unsigned TAPER_Z0 = 8192;
  localparam int unsigned TAPER_Z1 = 24576;
  localparam int unsigned TAPER_Z2 = 49152;
  localparam int unsigned TAPER_SHIFT = 15;
  localparam int unsigned TAPER_ZW = LEN_W - TAPER_SHIFT + 2;  // zone number, 0 .. 3 + 2^17
  localparam int unsigned TAPER_DW = TAPER_SHIFT + 3;  // signed distance to the next zone

  // Width in bytes of zone w >= 1 (the bytes from its first threshold to the next one).
  function automatic logic [TAPER_DW-1:0] taper_width(input logic [TAPER_ZW-1:0] w);
    if (w == TAPER_ZW'(1)) begin
      return TAPER_DW'(TAPER_Z1 - TAPER_Z0);
    end else if (w == TAPER_ZW'(2)) begin
      return TAPER_DW'(TAPER_Z2 - TAPER_Z1);
    end
    return TAPER_DW'(1 << TAPER_SHIFT);
  endfunction

  // Smallest distance between two thresholds (elaboration checks).
  function automatic int unsigned taper_min_width();
    int unsigned m;
    m = 1 << TAPER_SHIFT;
    if (TAPER_Z1 - TAPER_Z0 < m) m = TAPER_Z1 - TAPER_Z0;
    if (TAPER_Z2 - TAPER_Z1 < m) m = TAPER_Z2 - TAPER_Z1;
    return m;
  endfunction

  // Zone state at a segment's first token.
  typedef struct packed {
    logic                has;     // a zone boundary lies ahead (the first zone is not 0)
    logic [TAPER_ZW-1:0] zone;    // zone of the segment's first byte
    logic [TAPER_DW-1:0] offset;  // bytes from the segment's start to the next zone (signed)
  } taper_init_t;
endpackage : amp_tokbuf_pkg
