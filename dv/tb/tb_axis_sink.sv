// AXI4-Stream sink with expected beats

module tb_axis_sink #(
    parameter int unsigned DataW = 512,
    parameter int unsigned UserW = 35,
    parameter int unsigned Rings = 4
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               tvalid_i,
    output logic               tready_o,
    input  logic [  DataW-1:0] tdata_i,
    input  logic [DataW/8-1:0] tkeep_i,
    input  logic               tlast_i,
    input  logic [  UserW-1:0] tuser_i
);
  import tb_mem_pkg::*;

  typedef struct {
    int unsigned        seg;
    int unsigned        ring;
    bit                 job;
    logic [DataW-1:0]   data;
    logic [DataW/8-1:0] keep;
    logic               last;
    logic [UserW-1:0]   user;
    bit                 abortable;
    bit                 has_alt;
    logic [DataW-1:0]   alt;
  } item_t;

  item_t       items          [    $];
  int unsigned ptr            [Rings];
  int unsigned seg = 0;
  int unsigned received = 0;
  int          last_ring = -1;
  int          out_fd = 0;

  // Jobs that may stop early at a bag boundary (software abort)
  int unsigned jobs_entered   [Rings];
  int unsigned cur_job_bags   [Rings];
  bit          cur_abortable  [Rings];
  bit          in_bag         [Rings];
  int unsigned job_bags       [Rings] [int unsigned];

  // Load the expected stream
  initial begin
    string path;
    string line;
    string kind;
    int fd;
    int unsigned cur;
    item_t it;
    cur = 0;
    if ($value$plusargs("expect=%s", path)) begin
      fd = $fopen(path, "r");
      if (fd == 0) fail($sformatf("cannot open expected stream %s", path));
      else begin
        while ($fgets(
            line, fd
        )) begin
          if ($sscanf(line, "%s", kind) != 1) continue;
          if (kind == "S") void'($sscanf(line, "%s %h", kind, cur));
          else if (kind == "J") begin
            it = '{default: '0};
            if ($sscanf(line, "%s %h %h", kind, it.ring, it.abortable) < 3) it.abortable = 1'b0;
            it.seg = cur;
            it.job = 1'b1;
            items.push_back(it);
          end else if (kind == "B") begin
            it = '{default: '0};
            // A seventh field is a second data value that the beat may carry instead
            it.has_alt = $sscanf(
                line, "%s %h %h %h %h %h %h", kind, it.ring, it.data, it.keep, it.last, it.user, it.alt
            ) == 7;
            it.seg = cur;
            items.push_back(it);
          end
        end
        $fclose(fd);
      end
    end
    if ($value$plusargs("out=%s", path)) out_fd = $fopen(path, "w");
    foreach (ptr[r]) ptr[r] = 0;
    clear_jobs();
    $display("TB: %0d expected stream items", items.size());
  end

  // Next item of a ring in the current segment
  function automatic void seek(int unsigned r);
    while (ptr[r] < items.size() && (items[ptr[r]].seg != seg || items[ptr[r]].ring != r)) ptr[r]++;
  endfunction

  function automatic void skip_jobs(int unsigned r);
    seek(r);
    while (ptr[r] < items.size() && items[ptr[r]].job) begin
      enter_job(r);
      ptr[r]++;
      seek(r);
    end
  endfunction

  // Track the job that a ring's pointer has entered
  function automatic void enter_job(int unsigned r);
    cur_abortable[r] = items[ptr[r]].abortable;
    cur_job_bags[r] = 0;
    in_bag[r] = 1'b0;
    jobs_entered[r]++;
  endfunction

  function automatic void clear_jobs();
    for (int unsigned r = 0; r < Rings; r++) begin
      jobs_entered[r] = 0;
      cur_job_bags[r] = 0;
      cur_abortable[r] = 1'b0;
      in_bag[r] = 1'b0;
      job_bags[r].delete();
    end
  endfunction

  // Drop the expected beats left in the current job of a ring
  function automatic void drop_rest(int unsigned r);
    seek(r);
    while (ptr[r] < items.size() && !items[ptr[r]].job) begin
      ptr[r]++;
      seek(r);
    end
  endfunction

  // Close an abortable job whose stream ended at a bag boundary
  function automatic bit close_aborted(int unsigned r);
    if (!cur_abortable[r] || in_bag[r]) return 1'b0;
    drop_rest(r);
    cur_abortable[r] = 1'b0;
    return 1'b1;
  endfunction

  // Job n of a ring (counted from 0 in the segment) ended after exactly f bags
  function automatic void end_job(int unsigned r, int unsigned n, int unsigned f);
    int unsigned seen;
    seen = job_bags[r].exists(n) ? job_bags[r][n] : 0;
    if (n + 1 < jobs_entered[r]) begin
      if (seen != f)
        fail($sformatf("stream: ring %0d job %0d delivered %0d bags, record says %0d", r, n, seen, f
             ));
    end else if (n + 1 == jobs_entered[r]) begin
      if (seen != f || in_bag[r])
        fail($sformatf(
             "stream: ring %0d job %0d delivered %0d bags%s, record says %0d",
             r,
             n,
             seen,
             in_bag[r] ? " and part of one" : "",
             f
             ));
      drop_rest(r);
      cur_abortable[r] = 1'b0;
    end else if (n == jobs_entered[r]) begin
      if (f != 0)
        fail($sformatf("stream: ring %0d job %0d delivered no bag, record says %0d", r, n, f));
      seek(r);
      if (ptr[r] < items.size() && items[ptr[r]].job) begin
        enter_job(r);
        ptr[r]++;
      end
      drop_rest(r);
      cur_abortable[r] = 1'b0;
    end else begin
      fail($sformatf(
           "stream: ring %0d job %0d ended, but the stream has entered %0d jobs",
           r,
           n,
           jobs_entered[r]
           ));
    end
  endfunction

  function automatic bit at_job_end(int unsigned r);
    seek(r);
    return ptr[r] >= items.size() || items[ptr[r]].job;
  endfunction

  function automatic bit all_done();
    bit done;
    done = 1'b1;
    for (int unsigned r = 0; r < Rings; r++) begin
      skip_jobs(r);
      if (ptr[r] < items.size()) begin
        fail($sformatf(
             "stream: ring %0d still expects bag %0d after %0d beats",
             r,
             items[ptr[r]].user[31:0],
             received
             ));
        done = 1'b0;
      end
    end
    return done;
  endfunction

  function automatic void compare(int unsigned r);
    item_t e;
    logic [DataW-1:0] mask;
    if (last_ring >= 0 && last_ring != int'(r) && !at_job_end(last_ring))
      void'(close_aborted(last_ring));
    if (last_ring >= 0 && last_ring != int'(r) && !at_job_end(last_ring))
      fail($sformatf("stream: beat of ring %0d inside a job of ring %0d", r, last_ring));
    last_ring = r;
    skip_jobs(r);
    if (ptr[r] >= items.size()) begin
      fail($sformatf("stream: unexpected beat %0d on ring %0d, bag %0d", received, r, tuser_i[31:0]
           ));
      return;
    end
    e = items[ptr[r]];
    ptr[r]++;
    in_bag[r] = !tlast_i;
    if (tlast_i) begin
      cur_job_bags[r]++;
      job_bags[r][jobs_entered[r]-1] = cur_job_bags[r];
    end
    for (int unsigned j = 0; j < DataW / 8; j++) mask[8*j+:8] = {8{e.keep[j]}};
    if ((((tdata_i ^ e.data) & mask) != 0 && !(e.has_alt && ((tdata_i ^ e.alt) & mask) == 0))
        || tkeep_i != e.keep || tlast_i != e.last || tuser_i != e.user)
      fail($sformatf(
           {
             "stream: beat %0d (ring %0d, bag %0d) differs\n",
             "  expected tuser %h tlast %b tkeep %h tdata %h\n",
             "  received tuser %h tlast %b tkeep %h tdata %h"
           },
           received,
           r,
           e.user[31:0],
           e.user,
           e.last,
           e.keep,
           e.data & mask,
           tuser_i,
           tlast_i,
           tkeep_i,
           tdata_i & mask
           ));
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tready_o <= 1'b0;
      last_ring = -1;
    end else begin
      if (seg != sink_seg) begin
        seg = sink_seg;
        foreach (ptr[r]) ptr[r] = 0;
        last_ring = -1;
        clear_jobs();
      end
      if (tvalid_i && tready_o) begin
        logic [DataW-1:0] kept;
        compare(tuser_i[UserW-1-:2]);
        for (int unsigned j = 0; j < DataW / 8; j++)
        kept[8*j+:8] = tkeep_i[j] ? tdata_i[8*j+:8] : 8'h00;
        if (out_fd != 0) $fdisplay(out_fd, "%h %h %b %h", kept, tkeep_i, tlast_i, tuser_i);
        received++;
      end
      tready_o <= !gap(100 - tready_pct);
    end
  end

  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tvalid_i && !tready_o |=> tvalid_i && $stable(
      {tdata_i, tkeep_i, tlast_i, tuser_i}
  ))
  else fail("stream: payload changed before TREADY");

  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !tvalid_i)
  else fail("stream: TVALID in reset");

endmodule
