// Index buffer internal types

package cur_idx_pkg;

  localparam int unsigned CtxW = 8;
  localparam int unsigned BlockW = 10;
  localparam int unsigned BlockEntryW = 5;
  localparam int unsigned ChunkBlockW = 9;

  // Fetch of one index buffer block
  typedef struct packed {
    logic                     granted;  // ctx names a slot group, else a waiting chunk
    logic [CtxW-1:0]          ctx;
    logic [BlockW-1:0]        block;
    logic [1:0]               ring;     // place of the block among the chunk's four
    logic [cur_pkg::JobW-1:0] job;
    logic [cur_pkg::PosW-1:0] start;    // first index position of the chunk
    logic [ChunkBlockW-1:0]   number;   // block number within the chunk
    logic [BlockEntryW-1:0]   count;    // entries in the block, 1 to 16
  } cmd_t;

  // One read burst of a block fetch
  typedef struct packed {
    logic                   granted;
    logic [CtxW-1:0]        ctx;
    logic [BlockW-1:0]      block;
    logic [1:0]             ring;
    logic [BlockEntryW-1:0] first;    // block entry of the first element
    logic [1:0]             lane;     // lane of the first element in its beat
    logic [BlockEntryW-1:0] count;    // elements in the burst
    logic                   wide;     // 64-bit elements
    logic                   last;     // last burst of the block
  } burst_t;

  // Entries written into the index buffer by one beat
  typedef struct packed {
    logic            granted;
    logic [CtxW-1:0] ctx;
    logic [1:0]      ring;
    logic [2:0]      count;
    logic            block_done;
  } arrive_t;

endpackage
