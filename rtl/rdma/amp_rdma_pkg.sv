// amp_rdma_pkg: definitions shared by the submodules of the read DMA (amp_rdma).
// Field widths are sized for the largest legal DATA_BYTES (32); with DATA_BYTES = 16 the top bit
// of the byte-offset fields is zero. No logic; no latency.
package amp_rdma_pkg;
  import amp_pkg::*;

  localparam int unsigned RD_OFF_W = 5;  // byte offset within a beat (DATA_BYTES <= 32)
  localparam int unsigned RD_TOT_W = RD_OFF_W + 2;  // fill + count, 0 .. 2 * DATA_BYTES - 1
  localparam int unsigned RD_BEAT_W = 3;  // beat index within a burst (8 beats)
  localparam int unsigned RD_SEQ_W = 8;  // command sequence number of a port
  localparam int unsigned RD_GATHER_DEPTH = 4;  // gather entry buffer of the walker
  localparam int unsigned RD_GATHER_CHUNK = 2;  // list entries per list fetch, at most
  localparam int unsigned RD_CMD_DEPTH = 2;  // command FIFO of a port
  localparam int unsigned RD_OUT_DEPTH = 8;  // output FIFO RAM words of a port

  // Kind of a sub-command (walker -> splitter) and of a burst-queue entry.
  typedef enum logic [1:0] {
    SUB_DATA  = 2'd0,  // bytes of the command's stream
    SUB_LIST  = 2'd1,  // gather list entries for the walker
    SUB_EMPTY = 2'd2   // no AXI traffic: end of command, with or without an error response
  } rd_kind_e;

  // Sub-command: one contiguous byte range (DATA, LIST) or an end marker (EMPTY).
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [LEN_W-1:0]      len;       // bytes, at least 1 for DATA and LIST
    rd_kind_e              kind;
    logic                  cmd_last;  // the last burst (or EMPTY) of this ends the command
    logic [1:0]            resp;      // EMPTY: AXI_RESP_SLVERR/DECERR ends with an error beat
    logic [RD_SEQ_W-1:0]   seq;       // command sequence number
  } rd_sub_t;

  // Burst-queue entry: one burst (DATA, LIST) or an end marker (EMPTY), in port order.
  typedef struct packed {
    logic [AXI_ID_W-1:0]  id;
    logic [RD_BEAT_W-1:0] beats_m1;     // beats - 1
    logic [RD_OFF_W-1:0]  first_off;    // first valid byte in the first beat
    logic [RD_OFF_W-1:0]  last_end_m1;  // last valid byte in the last beat
    rd_kind_e             kind;
    logic                 cmd_last;
    logic [1:0]           resp;         // EMPTY only
  } rd_burst_t;

  // One row of the arrival table (per AXI ID).
  typedef struct packed {
    logic [RD_BEAT_W:0] good;   // beats arrived with OKAY, in order, before any error
    logic               err;    // an error beat arrived (at beat index 'good')
    logic               resp0;  // bit 0 of the error response (SLVERR 0, DECERR 1)
    logic               done;   // the rlast beat arrived
  } rd_arrival_t;

  // Kind of a return item in the shared pipeline.
  typedef enum logic [1:0] {
    ITEM_BEAT = 2'd0,  // data beat from the reorder buffer, to the port's merge stage
    ITEM_LIST = 2'd1,  // list beat from the reorder buffer, to the port's walker
    ITEM_END  = 2'd2,  // flush the residue as the command's last beat
    ITEM_ERR  = 2'd3   // error beat; clears the residue
  } rd_item_e;

  // Return item. BEAT: bytes [off, off+n) of the RAM word go to fill .. fill+n-1 of the stream
  // (rot = off - fill mod DATA_BYTES, total = fill + n). LIST: fill = 0, rot = off, total = n.
  typedef struct packed {
    rd_item_e            kind;
    logic [RD_OFF_W-1:0] rot;
    logic [RD_OFF_W-1:0] fill;
    logic [RD_TOT_W-1:0] total;
    logic                cmd_last;
    logic [1:0]          resp;      // ERR
    logic [RD_SEQ_W-1:0] seq;       // LIST: command sequence number
  } rd_item_t;

endpackage : amp_rdma_pkg
