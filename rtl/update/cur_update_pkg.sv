// Update unit definitions

package cur_update_pkg;

  import cur_pkg::*;

  // Gradient buffer: lines of UpdLanes FP32 values, one slot per loaded bag
  localparam int unsigned GradLines = GradWords / UpdLanes;
  localparam int unsigned GradLineW = $clog2(GradLines);
  localparam int unsigned GradSlots = 64;
  localparam int unsigned GradSlotW = $clog2(GradSlots);
  localparam int unsigned RowLineW = $clog2(MaxDim / UpdLanes);
  localparam int unsigned LineDataW = UpdLanes * FpW;

  // Fixed latencies of the divider, the square root and the Adagrad rate chain
  localparam int unsigned DivLatency = 30;
  localparam int unsigned SqrtLatency = 27;
  localparam int unsigned RateLatency = 2 * DivLatency + SqrtLatency + 12;

  // Write tags: kind and hazard entry
  localparam logic [1:0] WrTagRow = 2'd0;
  localparam logic [1:0] WrTagState = 2'd1;

  // control to gradient: load the gradient row of a bag
  typedef struct packed {
    logic [JobW-1:0]  job;
    logic [BagW-1:0]  bag;
    logic [AddrW-1:0] addr;   // gradient base + bag x gradient stride
    logic [LenW-1:0]  count;  // mean pooling: n
  } gload_t;

  // gradient to control: a loaded bag, in load order
  typedef struct packed {
    logic [GradSlotW-1:0] slot;
    logic                 err;    // SLVERR or DECERR on a gradient beat
    logic [FpW-1:0]       scale;  // fl(1 / n) for mean pooling, 1.0 otherwise
  } gready_t;

  // gradient line read, answered in request order
  typedef struct packed {
    logic [GradSlotW-1:0] slot;
    logic [RowLineW-1:0]  line;
  } gline_t;

  // control to the ordered sum: S of one update, g = mul(scale, G)
  typedef struct packed {
    logic [HazW-1:0]      entry;
    logic [JobW-1:0]      job;
    logic [GradSlotW-1:0] slot;
    logic [FpW-1:0]       scale;
  } sreq_t;

  typedef struct packed {
    logic [HazW-1:0] entry;
    logic [FpW-1:0]  sum;
  } sres_t;

  // control to the Adagrad rate chain
  typedef struct packed {
    logic [HazW-1:0] entry;
    logic [FpW-1:0]  sum;    // S
    logic [FpW-1:0]  state;  // s read from memory
    logic [FpW-1:0]  lr;
    logic [FpW-1:0]  eps;
    logic [DimW-1:0] dim;
  } rate_in_t;

  typedef struct packed {
    logic [HazW-1:0] entry;
    logic [FpW-1:0]  state;  // s + m
    logic [FpW-1:0]  rate;   // k
  } rate_out_t;

  // control to the row path, in row read order
  typedef struct packed {
    logic [HazW-1:0]      entry;
    logic [AddrW-1:0]     addr;   // first byte of the row
    logic                 bf16;
    logic [DimW-1:0]      dim;
    logic [GradSlotW-1:0] slot;
    logic [FpW-1:0]       scale;  // g = mul(scale, G)
    logic [FpW-1:0]       rate;   // k for Adagrad, lr for SGD
  } rctx_t;

  // row path to control: a row is finished, its command and data taken by the write port or
  // dropped after a halt; err reports a read error on one of its beats
  typedef struct packed {
    logic [HazW-1:0] entry;
    logic            err;
  } rdone_t;

  // Stages of the row path's lanes: the scale and rate multiplies, then the subtraction
  localparam int unsigned LaneMulStages = 3;
  localparam int unsigned LaneAddStages = 4;

  // Claimed update, as parked in the hazard table
  typedef struct packed {
    logic [31:0]          index;
    logic [GradSlotW-1:0] handle;
    logic [GradSlotW-1:0] slot;
    logic [FpW-1:0]       scale;
    logic [BagW-1:0]      bag;
    logic [31:0]          pos;
  } claim_t;

  // Row read waiting for the read port
  typedef struct packed {
    logic [HazW-1:0]      entry;
    logic [AddrW-1:0]     addr;
    logic [GradSlotW-1:0] slot;
    logic [FpW-1:0]       scale;
    logic [FpW-1:0]       rate;
  } row_item_t;

endpackage
