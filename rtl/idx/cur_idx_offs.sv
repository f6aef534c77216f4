// Offset stream to bag lengths

module cur_idx_offs #(
    parameter cur_pkg::cfg_t Cfg = cur_pkg::CfgDefault
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  cur_pkg::job_t    [     Cfg.jobs-1:0] job_table_i,
    input  logic                                 job_start_valid_i,
    output logic                                 job_start_ready_o,
    input  logic             [cur_pkg::JobW-1:0] job_start_i,
    input  logic             [     Cfg.jobs-1:0] abort_i,
    output logic                                 ar_valid_o,
    input  logic                                 ar_ready_i,
    output cur_pkg::idx_ax_t                     ar_o,
    input  logic                                 r_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  cur_pkg::idx_r_t                      r_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                 bag_valid_o,
    input  logic                                 bag_ready_i,
    output cur_pkg::bag_t                        bag_o
);

  import cur_pkg::*;

  // The descriptor and read beat structs carry fields that other units use
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int unsigned DataBeats = 32;
  localparam int unsigned Bursts = 16;
  localparam int unsigned MaxBurst = 16;
  localparam int unsigned OpenW = $clog2(Bursts + 1);
  localparam int unsigned ElemW = BagW + 1;
  localparam int unsigned BytesW = ElemW + 3;
  localparam int unsigned CreditW = $clog2(DataBeats + 1);
  localparam int unsigned BagFifoDepth = 4;
  localparam logic [2:0] Size16 = 3'd4;

  typedef struct packed {
    logic [JobW-1:0] job;
    logic [1:0]      lane;   // lane of the first element in its beat
    logic [6:0]      count;  // elements in the burst
    logic            wide;   // 64-bit offsets
    logic            last;   // last burst of the job
  } burst_t;

  typedef enum logic [1:0] {
    TokElem  = 2'd0,
    TokEnd   = 2'd1,
    TokError = 2'd2,
    TokAbort = 2'd3
  } token_e;

  typedef struct packed {
    token_e           kind;
    logic [JobW-1:0]  job;
    logic [ElemW-1:0] elem;
    logic [63:0]      value;
  } token_t;

  // Select a job's descriptor without indexing past the table
  function automatic desc_t job_desc(job_t [Cfg.jobs-1:0] jobs, logic [JobW-1:0] job);
    desc_t desc;
    desc = '0;
    for (int j = 0; j < Cfg.jobs; j++) begin
      if (job == JobW'(j)) desc = jobs[j].desc;
    end
    return desc;
  endfunction

  // Select one job's bit
  function automatic logic [Cfg.jobs-1:0] job_mask(logic [JobW-1:0] job);
    logic [Cfg.jobs-1:0] mask;
    for (int j = 0; j < Cfg.jobs; j++) begin
      mask[j] = (job == JobW'(j));
    end
    return mask;
  endfunction

  // Mark stopped jobs by slot
  // Bursts carry the job slot. A slot starts again only after its record, and the record waits
  // until every burst of the slot has left u_bursts, therefore a burst of an earlier job never
  // carries the slot of a running one.
  logic [Cfg.jobs-1:0] killed_q;
  logic [Cfg.jobs-1:0] kill_set;
  logic [Cfg.jobs-1:0] start_set;
  logic                job_start;
  logic                issue_job_ready;
  logic                consume_job_ready;

  assign job_start_ready_o = issue_job_ready && consume_job_ready;
  assign job_start         = job_start_valid_i && job_start_ready_o;

  assign start_set         = job_start ? job_mask(job_start_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      killed_q <= '0;
    end else begin
      killed_q <= (killed_q & ~start_set) | kill_set;
    end
  end

  // Queue jobs for the issuer and the consumer
  logic            issue_job_valid;
  logic            issue_job_pop;
  logic [JobW-1:0] issue_job;
  logic            consume_job_valid;
  logic            consume_job_pop;
  logic [JobW-1:0] consume_job;

  cur_fifo #(
      .data_t(logic [JobW-1:0]),
      .Depth (MaxJobs)
  ) u_issue_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_start_valid_i && consume_job_ready),
      .in_ready_o (issue_job_ready),
      .in_data_i  (job_start_i),
      .out_valid_o(issue_job_valid),
      .out_ready_i(issue_job_pop),
      .out_data_o (issue_job),
      .count_o    ()
  );

  cur_fifo #(
      .data_t(logic [JobW-1:0]),
      .Depth (MaxJobs)
  ) u_consume_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_start_valid_i && issue_job_ready),
      .in_ready_o (consume_job_ready),
      .in_data_i  (job_start_i),
      .out_valid_o(consume_job_valid),
      .out_ready_i(consume_job_pop),
      .out_data_o (consume_job),
      .count_o    ()
  );

  // Issue offset bursts
  logic                  issue_active_q;
  logic    [   JobW-1:0] issue_job_q;
  logic    [  AddrW-1:0] issue_addr_q;
  logic    [ BytesW-1:0] issue_left_q;
  logic    [  ElemW-1:0] issue_elem_q;
  logic                  issue_wide_q;
  logic    [CreditW-1:0] credit_q;
  logic                  ar_valid_q;
  idx_ax_t               ar_q;
  logic                  burst_ready;
  logic                  burst_push;
  burst_t                burst_in;
  logic                  beat_pop;
  desc_t                 issue_desc;
  logic                  issue_killed;

  assign issue_desc = job_desc(job_table_i, issue_job);

  // Look up whether the held job was stopped
  always_comb begin
    issue_killed = 1'b0;
    for (int j = 0; j < Cfg.jobs; j++) begin
      if (issue_job_q == JobW'(j)) issue_killed = killed_q[j];
    end
  end

  // Start the next job; a job of no bags reads nothing
  assign issue_job_pop = issue_job_valid && !issue_active_q;

  // Size the next burst: at most 16 beats, never across 4 KB
  logic [       3:0] head_offset;
  logic [       8:0] beats_to_page;
  logic [  BytesW:0] bytes_needed;
  logic [       4:0] beats_needed;
  logic [       4:0] beats;
  logic [       8:0] span;
  logic [BytesW-1:0] covered;
  logic [       6:0] count;
  logic              last_burst;
  logic              issue;

  always_comb begin
    head_offset   = issue_addr_q[3:0];
    beats_to_page = 9'd256 - {1'b0, issue_addr_q[11:4]};
    bytes_needed  = (BytesW + 1)'(head_offset) + (BytesW + 1)'(issue_left_q);
    if (bytes_needed > (BytesW + 1)'(MaxBurst * 16)) begin
      beats_needed = 5'(MaxBurst);
    end else begin
      beats_needed = 5'((bytes_needed + 15) >> 4);
    end
    beats = beats_needed;
    if (9'(beats) > beats_to_page) beats = 5'(beats_to_page);
    span = {beats, 4'b0000} - 9'(head_offset);
    if (BytesW'(span) > issue_left_q) begin
      covered = issue_left_q;
    end else begin
      covered = BytesW'(span);
    end
    count      = issue_wide_q ? 7'(covered >> 3) : 7'(covered >> 2);
    last_burst = (covered == issue_left_q);
  end

  assign issue = issue_active_q && !issue_killed && burst_ready
      && (credit_q >= CreditW'(MaxBurst)) && (!ar_valid_q || ar_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_active_q <= 1'b0;
      ar_valid_q     <= 1'b0;
      credit_q       <= CreditW'(DataBeats);
    end else begin
      if (issue_job_pop) begin
        issue_active_q <= (issue_desc.bag_count != '0);
      end else if (issue_active_q && (issue_killed || (issue && last_burst))) begin
        issue_active_q <= 1'b0;
      end
      if (issue) begin
        ar_valid_q <= 1'b1;
      end else if (ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end
      credit_q <= credit_q - (issue ? CreditW'(beats) : '0) + CreditW'(beat_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_job_pop) begin
      issue_job_q  <= issue_job;
      issue_addr_q <= issue_desc.offsets_addr;
      issue_wide_q <= issue_desc.offset64;
      issue_elem_q <= '0;
      if (issue_desc.offset64) begin
        issue_left_q <= {ElemW'(issue_desc.bag_count) + 1'b1, 3'b000};
      end else begin
        issue_left_q <= {1'b0, ElemW'(issue_desc.bag_count) + 1'b1, 2'b00};
      end
    end else if (issue) begin
      issue_addr_q <= {issue_addr_q[AddrW-1:4] + (AddrW - 4)'(beats), 4'b0000};
      issue_left_q <= issue_left_q - covered;
      issue_elem_q <= issue_elem_q + ElemW'(count);
    end
    if (issue) begin
      ar_q.id    <= IdxIdOffsets;
      ar_q.addr  <= {issue_addr_q[AddrW-1:4], 4'b0000};
      ar_q.len   <= 8'(beats - 1'b1);
      ar_q.size  <= Size16;
      ar_q.burst <= AxiBurstIncr;
      ar_q.cache <= 4'b0011;
      ar_q.prot  <= 3'b000;
    end
  end

  assign ar_valid_o     = ar_valid_q;
  assign ar_o           = ar_q;

  // Record each burst for the in-order responses
  assign burst_push     = issue;
  assign burst_in.job   = issue_job_q;
  assign burst_in.lane  = issue_wide_q ? {1'b0, head_offset[3]} : head_offset[3:2];
  assign burst_in.count = count;
  assign burst_in.wide  = issue_wide_q;
  assign burst_in.last  = last_burst;

  logic   burst_valid;
  logic   burst_pop;
  burst_t burst;

  cur_fifo #(
      .data_t(burst_t),
      .Depth (Bursts)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (burst_push),
      .in_ready_o (burst_ready),
      .in_data_i  (burst_in),
      .out_valid_o(burst_valid),
      .out_ready_i(burst_pop),
      .out_data_o (burst),
      .count_o    ()
  );

  // Buffer read data; a burst is used only once all its beats are in
  // The error is kept per beat, because a failed beat stops the job at its own first entry. It
  // sits in a FIFO of its own that moves in step with the data, so that the data FIFO stays
  // within the largest flop array that synthesis accepts.
  localparam int unsigned DoneW = $clog2(Bursts + 1);

  logic                data_valid;
  logic [IdxDataW-1:0] data;
  logic                beat_err;
  logic                done_valid;
  logic [   DoneW-1:0] done_count_q;

  cur_fifo #(
      .data_t(logic [IdxDataW-1:0]),
      .Depth (DataBeats)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (r_valid_i),
      .in_ready_o (),
      .in_data_i  (r_i.data),
      .out_valid_o(data_valid),
      .out_ready_i(beat_pop),
      .out_data_o (data),
      .count_o    ()
  );

  cur_fifo #(
      .data_t(logic),
      .Depth (DataBeats)
  ) u_data_err (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (r_valid_i),
      .in_ready_o (),
      .in_data_i  (r_i.resp[1]),
      .out_valid_o(),
      .out_ready_i(beat_pop),
      .out_data_o (beat_err),
      .count_o    ()
  );

  // Count bursts whose last beat is in
  assign done_valid = (done_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_count_q <= '0;
    end else begin
      done_count_q <= done_count_q + DoneW'(r_valid_i && r_i.last) - DoneW'(burst_pop);
    end
  end

  // Consumer: one element or one end token a cycle
  logic                                in_burst_q;
  logic   [                       1:0] lane_q;
  logic   [                       6:0] left_q;
  logic   [                 ElemW-1:0] elem_q;
  logic                                end_due_q;
  logic   [                       1:0] lane;
  logic   [                       6:0] left;
  logic   [                       1:0] last_lane;
  logic                                step;
  logic                                discard;
  logic                                token_valid;
  token_t                              token;
  logic                                token_room;
  logic   [                       2:0] bags_pending;
  logic   [$clog2(BagFifoDepth+1)-1:0] bag_count;
  desc_t                               consume_desc;
  logic   [                      63:0] element;
  logic                                kill_valid;
  logic   [                  JobW-1:0] kill_job;
  logic                                burst_killed;
  logic                                consume_killed;
  logic                                consume_abort;

  assign consume_desc = job_desc(job_table_i, consume_job);
  assign lane         = in_burst_q ? lane_q : burst.lane;
  assign left         = in_burst_q ? left_q : burst.count;
  assign last_lane    = burst.wide ? 2'd1 : 2'd3;
  assign token_room   = (3'(bag_count) + bags_pending) < 3'(BagFifoDepth);

  // Look up the stopped and aborted flags of the head burst and the current job
  always_comb begin
    burst_killed   = 1'b0;
    consume_killed = 1'b0;
    consume_abort  = 1'b0;
    for (int j = 0; j < Cfg.jobs; j++) begin
      if (burst.job == JobW'(j)) burst_killed = killed_q[j];
      if (consume_job == JobW'(j)) begin
        consume_killed = killed_q[j];
        consume_abort  = abort_i[j];
      end
    end
  end

  // Pick the element of the current lane
  always_comb begin
    if (burst.wide) begin
      element = data[lane[0]*64+:64];
    end else begin
      element = {32'b0, data[lane*32+:32]};
    end
  end

  always_comb begin
    step            = 1'b0;
    discard         = 1'b0;
    token_valid     = 1'b0;
    consume_job_pop = 1'b0;
    kill_set        = '0;
    token           = '0;
    token.job       = consume_job;
    token.elem      = elem_q;
    token.value     = element;
    if (kill_valid) kill_set = job_mask(kill_job);
    if (burst_valid && done_valid && burst_killed) begin
      // Drop the rest of a stopped job
      step    = 1'b1;
      discard = 1'b1;
    end else if (consume_job_valid && consume_killed) begin
      consume_job_pop = 1'b1;
    end else if (consume_job_valid && token_room) begin
      if (end_due_q || (consume_desc.bag_count == '0)) begin
        token.kind      = TokEnd;
        token.elem      = ElemW'(consume_desc.bag_count);
        token_valid     = 1'b1;
        consume_job_pop = 1'b1;
      end else if (consume_abort) begin
        token.kind      = TokAbort;
        token_valid     = 1'b1;
        consume_job_pop = 1'b1;
        kill_set        = kill_set | job_mask(consume_job);
      end else if (burst_valid && done_valid && (burst.job == consume_job)) begin
        if (beat_err) begin
          token.kind      = TokError;
          token_valid     = 1'b1;
          consume_job_pop = 1'b1;
          kill_set        = kill_set | job_mask(consume_job);
        end else begin
          token.kind  = TokElem;
          token_valid = 1'b1;
          step        = 1'b1;
        end
      end
    end
  end

  assign beat_pop  = step && ((lane == last_lane) || (left == 7'd1));
  assign burst_pop = step && (left == 7'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_burst_q <= 1'b0;
      end_due_q  <= 1'b0;
      elem_q     <= '0;
    end else begin
      if (step) begin
        in_burst_q <= (left != 7'd1);
      end
      if (consume_job_pop) begin
        end_due_q <= 1'b0;
        elem_q    <= '0;
      end else if (step && !discard) begin
        end_due_q <= burst.last && (left == 7'd1);
        elem_q    <= elem_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      lane_q <= beat_pop ? 2'b00 : lane + 1'b1;
      left_q <= left - 1'b1;
    end
  end

  // Subtract the low halves and compare the high halves
  localparam int unsigned HalfW = 32;

  logic               c1_valid_q;
  token_t             c1_q;
  logic   [     63:0] prev_q;
  logic   [  HalfW:0] prev_high_plus_one_q;
  logic   [     63:0] c1_prev_q;
  logic   [  HalfW:0] c1_low_q;
  logic               c1_high_less_q;
  logic               c1_high_equal_q;
  logic               c1_high_equal_plus_one_q;
  logic   [HalfW-1:0] value_high;
  logic   [HalfW-1:0] prev_high;

  assign value_high = token.value[63:HalfW];
  assign prev_high  = prev_q[63:HalfW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= token_valid;
    end
  end

  // Keep the high half plus one beside the previous offset, with its carry, so that an all-ones
  // high half never matches
  always_ff @(posedge clk_i) begin
    if (token_valid) begin
      c1_q                     <= token;
      c1_prev_q                <= prev_q;
      c1_low_q                 <= {1'b0, token.value[HalfW-1:0]} - {1'b0, prev_q[HalfW-1:0]};
      c1_high_less_q           <= value_high < prev_high;
      c1_high_equal_q          <= value_high == prev_high;
      c1_high_equal_plus_one_q <= {1'b0, value_high} == prev_high_plus_one_q;
      if (token.kind == TokElem) begin
        prev_q               <= token.value;
        prev_high_plus_one_q <= {1'b0, value_high} + 1'b1;
      end
    end
  end

  // Check the bag
  logic              c2_valid_q;
  token_t            c2_q;
  logic   [    63:0] c2_prev_q;
  logic   [ HalfW:0] c2_low_q;
  logic              c2_high_less_q;
  logic              c2_high_equal_q;
  logic              c2_high_equal_plus_one_q;
  logic              order_error;
  logic              high_match;
  logic              dead_q;
  logic   [JobW-1:0] dead_job_q;
  logic              bag_push;
  bag_t              bag_in;
  logic              ends_job;
  logic              bag_fifo_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q <= 1'b0;
    end else begin
      c2_valid_q <= c1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c1_valid_q) begin
      c2_q                     <= c1_q;
      c2_prev_q                <= c1_prev_q;
      c2_low_q                 <= c1_low_q;
      c2_high_less_q           <= c1_high_less_q;
      c2_high_equal_q          <= c1_high_equal_q;
      c2_high_equal_plus_one_q <= c1_high_equal_plus_one_q;
    end
  end

  // Take the low borrow into the high compares
  // The high halves are compared a stage early and never subtracted, so that no carry chain
  // runs into the bag check. With a borrow the offsets are out of order when the high half is
  // at most the previous one, and the high halves match when it is one more.
  assign order_error = c2_low_q[HalfW] ? (c2_high_less_q || c2_high_equal_q) : c2_high_less_q;
  assign high_match  = c2_low_q[HalfW] ? c2_high_equal_plus_one_q : c2_high_equal_q;

  always_comb begin
    bag_push      = 1'b0;
    ends_job      = 1'b0;
    bag_in        = '0;
    bag_in.job    = c2_q.job;
    bag_in.bag    = BagW'(c2_q.elem - 1'b1);
    bag_in.start  = c2_prev_q[PosW-1:0];
    bag_in.len    = c2_low_q[LenW-1:0];
    bag_in.status = StatusOk;
    if (c2_valid_q && !(dead_q && (dead_job_q == c2_q.job))) begin
      unique case (c2_q.kind)
        TokElem: begin
          if (c2_q.elem != '0) begin
            bag_push = 1'b1;
            if (order_error) begin
              bag_in.last   = 1'b1;
              bag_in.status = StatusOffsetOrder;
              ends_job      = 1'b1;
            end else if (!high_match || (c2_low_q[HalfW-1:0] > HalfW'(MaxBagLen))) begin
              bag_in.last   = 1'b1;
              bag_in.status = StatusBagTooLong;
              ends_job      = 1'b1;
            end
          end
        end
        TokEnd: begin
          bag_push = 1'b1;
          bag_in.last = 1'b1;
          bag_in.bag = BagW'(c2_q.elem);
        end
        default: begin
          bag_push      = 1'b1;
          bag_in.last   = 1'b1;
          bag_in.status = (c2_q.kind == TokError) ? StatusReadError : StatusAborted;
          bag_in.bag    = (c2_q.elem == '0) ? '0 : BagW'(c2_q.elem - 1'b1);
        end
      endcase
    end
  end

  assign kill_valid = ends_job;
  assign kill_job   = c2_q.job;

  // Forget the stopped job once another job's token passes or its slot starts again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q <= 1'b0;
    end else if (ends_job) begin
      dead_q <= 1'b1;
    end else if ((c2_valid_q && (c2_q.job != dead_job_q))
        || (job_start && (job_start_i == dead_job_q))) begin
      dead_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ends_job) dead_job_q <= c2_q.job;
  end

  assign bags_pending = 3'(c1_valid_q) + 3'(c2_valid_q);

  // Count each job's bursts until the consumer pops them, and note the jobs the issuer holds
  // The last bag of a stopped job is held here until its bursts are answered and dropped,
  // because its record must follow the last read that it issued.
  logic [Cfg.jobs-1:0]            own_q;
  logic [Cfg.jobs-1:0][OpenW-1:0] open_q;
  logic                           issue_done;
  logic [    JobW-1:0]            issue_done_job;
  logic [Cfg.jobs-1:0]            busy;
  logic                           bag_busy;
  logic                           fifo_valid;

  assign issue_done = (issue_job_pop && (issue_desc.bag_count == '0))
      || (issue_active_q && (issue_killed || (issue && last_burst)));
  assign issue_done_job = issue_job_pop ? issue_job : issue_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_q  <= '0;
      open_q <= '0;
    end else begin
      own_q <= (own_q | start_set) & ~(issue_done ? job_mask(issue_done_job) : '0);
      for (int j = 0; j < Cfg.jobs; j++) begin
        open_q[j] <= open_q[j] + OpenW'(issue && (issue_job_q == JobW'(j)))
            - OpenW'(burst_pop && (burst.job == JobW'(j)));
      end
    end
  end

  always_comb begin
    bag_busy = 1'b0;
    for (int j = 0; j < Cfg.jobs; j++) begin
      busy[j] = own_q[j] || (open_q[j] != '0);
      if (bag_o.job == JobW'(j)) bag_busy = busy[j];
    end
  end

  assign bag_valid_o = fifo_valid && !(bag_o.last && bag_busy);

  cur_fifo #(
      .data_t(bag_t),
      .Depth (BagFifoDepth)
  ) u_bag_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (bag_push),
      .in_ready_o (bag_fifo_ready),
      .in_data_i  (bag_in),
      .out_valid_o(fifo_valid),
      .out_ready_i(bag_ready_i && bag_valid_o),
      .out_data_o (bag_o),
      .count_o    (bag_count)
  );

  /* verilator lint_on PINCONNECTEMPTY */
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  logic [64:0] offset_step;

  assign offset_step = {1'b0, c2_q.value} - {1'b0, c2_prev_q};

  a_high_compare :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c2_valid_q && (c2_q.kind == TokElem) && (c2_q.elem != '0) |->
      (order_error == offset_step[64]) && (high_match == (offset_step[64:HalfW] == '0)));

  a_bag_too_long :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bag_push && (c2_q.kind == TokElem) && (c2_q.elem != '0) |->
      (bag_in.status == StatusBagTooLong)
      == (!offset_step[64] && (offset_step[63:0] > 64'(MaxBagLen))));

  a_bag_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bag_push |-> bag_fifo_ready);

  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditW'(DataBeats));

  a_done_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_count_q <= DoneW'(Bursts));

  a_beat_has_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step |-> data_valid && burst_valid);

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));

  a_bag_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bag_valid_o && !bag_ready_i |=> bag_valid_o && $stable(
      bag_o
  ));

  // Take a beat only for the job that issued its burst
  a_beat_own_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step && !discard |-> consume_job_valid && (burst.job == consume_job) && !burst_killed);

  // Retire a job in the cycle of its end, abort or error token
  a_last_token_pops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_valid && (token.kind != TokElem) |-> consume_job_pop);

  // Issue only for a held job, and start a slot only once it is drained
  logic issue_owned;
  logic start_idle;
  logic pop_counted;

  assign issue_owned = (own_q & job_mask(issue_job_q)) != '0;
  assign start_idle  = (busy & job_mask(job_start_i)) == '0;

  always_comb begin
    pop_counted = 1'b0;
    for (int j = 0; j < Cfg.jobs; j++) begin
      if (burst.job == JobW'(j)) pop_counted = open_q[j] != '0;
    end
  end

  a_issue_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> issue_owned);

  a_start_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_start |-> start_idle);

  a_pop_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_pop |-> pop_counted);

  // Let a job's last bag leave only once no burst of the job is left
  a_last_bag_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bag_valid_o && bag_o.last |-> !bag_busy && !(burst_valid && (burst.job == bag_o.job)));

  a_burst_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue |-> (12'(issue_addr_q[11:4]) + 12'(beats)) <= 12'd256);
`endif

endmodule
