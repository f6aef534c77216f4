// Pooled row placement for the write port

module cur_out_axi_row #(
    parameter cur_pkg::cfg_t Cfg = cur_pkg::CfgTraining
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  cur_pkg::job_t   [         Cfg.jobs-1:0] job_table_i,
    input  logic                                    obeat_valid_i,
    output logic                                    obeat_ready_o,
    input  cur_pkg::obeat_t                         obeat_i,
    input  logic            [cur_pkg::RowDataW-1:0] obeat_data_i,
    output logic                                    cmd_valid_o,
    input  logic                                    cmd_ready_i,
    output cur_pkg::wcmd_t                          cmd_o,
    output logic            [    cur_pkg::JobW-1:0] cmd_job_o,
    output logic            [    cur_pkg::BagW-1:0] cmd_bag_o,
    output logic                                    data_valid_o,
    input  logic                                    data_ready_i,
    output cur_pkg::wdata_t                         data_o,
    output logic                                    token_valid_o,
    input  logic                                    token_ready_i,
    output cur_pkg::obeat_t                         token_o,
    output logic                                    row_valid_o,
    output logic            [    cur_pkg::JobW-1:0] row_job_o,
    output logic            [    cur_pkg::BagW-1:0] row_bag_o,
    output logic                                    row_zeroed_o
);

  import cur_pkg::*;

  localparam int unsigned BeatBytes = RowDataW / 8;
  localparam int unsigned ByteW = $clog2(BeatBytes);
  localparam int unsigned CmdDepth = 4;
  localparam int unsigned DataDepth = 6;
  localparam int unsigned JobIdxW = $clog2(Cfg.jobs);

  typedef struct packed {
    wcmd_t           cmd;
    logic [JobW-1:0] job;
    logic [BagW-1:0] bag;
  } row_cmd_t;

  // Rotate a beat left by whole bytes
  function automatic logic [RowDataW-1:0] rotate(logic [RowDataW-1:0] data, logic [ByteW-1:0] by);
    return (data << (8 * by)) | (data >> (RowDataW - 8 * by));
  endfunction

  logic                advance;
  logic                take;
  logic                first_q;
  logic [        31:0] lo_q;
  logic [WrBytesW-1:0] bytes_q;
  // Only the output fields of the job are read here
  /* verilator lint_off UNUSEDSIGNAL */
  job_t                job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WrBytesW-1:0] bytes;
  logic [        32:0] lo_sum;

  assign job = job_table_i[JobIdxW'(obeat_i.job)];
  assign bytes = (job.desc.out_fmt == OutFp32) ? {job.desc.dim, 2'b00} : {1'b0, job.desc.dim, 1'b0};
  assign lo_sum = {1'b0, lo_q} + {1'b0, job.desc.out_stride};
  assign take = obeat_valid_i && advance;

  assign obeat_ready_o = advance && rst_ni;

  // Stage 1: low address word of the bag, stepped by the stride from bag to bag
  logic                  a_valid_q;
  obeat_t                a_beat_q;
  logic   [RowDataW-1:0] a_data_q;
  logic                  a_first_q;
  logic                  a_bag0_q;
  logic                  a_carry_q;
  logic   [        31:0] a_base_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      first_q   <= 1'b1;
    end else if (advance) begin
      a_valid_q <= obeat_valid_i;
      if (obeat_valid_i) begin
        first_q <= obeat_i.last || obeat_i.job_end;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      a_beat_q  <= obeat_i;
      a_data_q  <= obeat_data_i;
      a_first_q <= first_q && !obeat_i.job_end;
      if (first_q && !obeat_i.job_end) begin
        a_bag0_q    <= (obeat_i.bag == '0);
        a_base_hi_q <= job.desc.out_base[63:32];
        bytes_q     <= bytes;
        if (obeat_i.bag == '0) begin
          lo_q      <= job.desc.out_base[31:0];
          a_carry_q <= 1'b0;
        end else begin
          lo_q      <= lo_sum[31:0];
          a_carry_q <= lo_sum[32];
        end
      end
    end
  end

  // Stage 2: high address word and the beat turned to its memory byte lanes
  logic                  b_valid_q;
  obeat_t                b_beat_q;
  logic   [RowDataW-1:0] b_rot_q;
  logic                  b_first_q;
  logic                  b_extra_q;
  logic   [   ByteW-1:0] b_offset_q;
  logic   [        31:0] b_lo_q;
  logic   [WrBytesW-1:0] b_bytes_q;
  logic   [        31:0] hi_q;
  logic   [     ByteW:0] tail_sum;

  // A row needs one beat more than post gives when its tail spills past a beat boundary
  assign tail_sum = {1'b0, lo_q[ByteW-1:0]} + {1'b0, ByteW'(bytes_q - 1'b1)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (advance) begin
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && a_valid_q) begin
      b_beat_q   <= a_beat_q;
      b_rot_q    <= rotate(a_data_q, lo_q[ByteW-1:0]);
      b_first_q  <= a_first_q;
      b_extra_q  <= tail_sum[ByteW];
      b_offset_q <= lo_q[ByteW-1:0];
      b_lo_q     <= lo_q;
      b_bytes_q  <= bytes_q;
      if (a_first_q) begin
        hi_q <= a_bag0_q ? a_base_hi_q : hi_q + 32'(a_carry_q);
      end
    end
  end

  // Output: merge the spill of the previous beat below the row offset
  logic                     extra_q;
  logic     [ RowDataW-1:0] prev_q;
  logic     [ RowDataW-1:0] merged;
  logic     [BeatBytes-1:0] upper;
  logic                     is_data;
  logic                     room;
  logic                     emit;
  logic                     hold;
  logic                     cmd_push;
  logic                     data_push;
  logic                     token_push;
  logic                     cmd_in_ready;
  logic                     data_in_ready;
  logic                     token_in_ready;
  row_cmd_t                 cmd_in;
  row_cmd_t                 cmd_out;
  wdata_t                   data_in;

  assign upper = ~((BeatBytes'(1) << b_offset_q) - 1'b1);

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < BeatBytes; byte_index++) begin
      merged[byte_index*8+:8] = upper[byte_index] ? b_rot_q[byte_index*8+:8] :
          prev_q[byte_index*8+:8];
    end
  end

  assign is_data = b_valid_q && !b_beat_q.job_end;
  assign room = b_beat_q.job_end ? token_in_ready :
      (data_in_ready && (!b_first_q || extra_q || cmd_in_ready));
  assign emit = b_valid_q && room;
  assign hold = is_data && b_beat_q.last && b_extra_q && !extra_q;
  assign advance = !b_valid_q || (room && !hold);

  assign cmd_push = emit && is_data && b_first_q && !extra_q;
  assign data_push = emit && is_data;
  assign token_push = emit && b_beat_q.job_end;

  assign cmd_in = '{
          cmd: '{addr: {hi_q, b_lo_q}, bytes: b_bytes_q, tag: '0},
          job: b_beat_q.job,
          bag: b_beat_q.bag
      };
  assign data_in = '{
          data: extra_q ? b_rot_q : merged,
          last: b_beat_q.last && (extra_q || !b_extra_q),
          poison: 1'b0
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      extra_q <= 1'b0;
    end else if (data_push) begin
      extra_q <= hold;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_push) begin
      prev_q <= b_rot_q;
    end
  end

  // Queue commands, beats and job end tokens
  cur_fifo #(
      .data_t(row_cmd_t),
      .Depth (CmdDepth)
  ) u_cmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_push),
      .in_ready_o (cmd_in_ready),
      .in_data_i  (cmd_in),
      .out_valid_o(cmd_valid_o),
      .out_ready_i(cmd_ready_i),
      .out_data_o (cmd_out),
      /* verilator lint_off PINCONNECTEMPTY */
      // Leave the fill level open because the ready output covers it
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign cmd_o     = cmd_out.cmd;
  assign cmd_job_o = cmd_out.job;
  assign cmd_bag_o = cmd_out.bag;

  cur_fifo #(
      .data_t(wdata_t),
      .Depth (DataDepth)
  ) u_data_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (data_push),
      .in_ready_o (data_in_ready),
      .in_data_i  (data_in),
      .out_valid_o(data_valid_o),
      .out_ready_i(data_ready_i),
      .out_data_o (data_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Hold one token per job in flight while its writes complete
  cur_fifo #(
      .data_t(obeat_t),
      .Depth (Cfg.jobs)
  ) u_token_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (token_push),
      .in_ready_o (token_in_ready),
      .in_data_i  (b_beat_q),
      .out_valid_o(token_valid_o),
      .out_ready_i(token_ready_i),
      .out_data_o (token_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign row_valid_o  = cmd_push;
  assign row_job_o    = b_beat_q.job;
  assign row_bag_o    = b_beat_q.bag;
  assign row_zeroed_o = b_beat_q.zeroed;

`ifndef SYNTHESIS
  logic [BagW-1:0] next_bag_q;

  always_ff @(posedge clk_i) begin
    if (take && !obeat_i.job_end && obeat_i.last) begin
      next_bag_q <= obeat_i.bag + 1'b1;
    end else if (take && obeat_i.job_end) begin
      next_bag_q <= '0;
    end
  end

  a_obeat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      obeat_valid_i && !obeat_ready_o |=> obeat_valid_i && $stable(
      obeat_i
  ) && $stable(
      obeat_data_i
  ));
  a_bags_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take && first_q && !obeat_i.job_end && obeat_i.bag != '0 |-> obeat_i.bag == next_bag_q);
  a_token_between_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && obeat_i.job_end |-> first_q);
  a_row_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_push |-> cmd_in.cmd.bytes != '0 && cmd_in.cmd.bytes <= WrBytesW'(4096));
  a_extra_at_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) extra_q |-> b_valid_q && b_beat_q.last);
`endif

endmodule
