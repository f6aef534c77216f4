// Update write sequence checker

module tb_write_log #(
    parameter type req_t = cur_pkg::wr_axi_req_t,
    parameter type rsp_t = cur_pkg::wr_axi_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input req_t req_i,
    input rsp_t rsp_i
);
  import tb_mem_pkg::*;

  localparam int unsigned IdW = $bits(req_i.aw.id);
  localparam int unsigned BusBytes = $bits(req_i.w.strb);

  // Job modes of the expected log
  localparam int unsigned ModeExact = 0;
  localparam int unsigned ModeCut = 1;
  localparam int unsigned ModePrefix = 2;

  typedef struct {
    logic [BusBytes*8-1:0] data;
    logic [BusBytes-1:0]   strb;
  } beat_t;

  typedef struct {
    logic [IdW-1:0] id;
    addr_t          addr;
    int unsigned    len;
    beat_t          beats[$];
  } burst_t;

  // Bursts waiting for W beats, in AW order, and bursts waiting for B, by ID
  burst_t      open_bursts   [     $];
  burst_t      sent          [logic          [IdW-1:0]];

  // Expected sequences: segments (a row's bytes within one page, or a state word) and their writes
  addr_t       seg_addr      [     $];
  int unsigned seg_len       [     $];
  bit          seg_open      [     $];
  string       seg_init      [     $];
  int unsigned seg_first     [     $];
  int unsigned seg_entries   [     $];
  int unsigned seg_seen      [     $];
  bit          seg_wrong     [     $];
  int unsigned seg_at        [addr_t];
  int unsigned line_segs     [addr_t]                   [$];
  int unsigned ent_job       [     $];
  int unsigned ent_bag       [     $];
  int unsigned ent_pos       [     $];
  string       ent_data      [     $];
  int unsigned job_mode      [int unsigned];
  addr_t       job_record    [int unsigned];
  int unsigned job_slot      [int unsigned];
  int unsigned job_bags      [int unsigned];
  bit          active = 1'b0;
  longint      checked = 0;
  longint      untracked = 0;

  function automatic int unsigned nibble(byte c);
    if (c >= "a") return c - "a" + 10;
    if (c >= "A") return c - "A" + 10;
    return c - "0";
  endfunction

  function automatic logic [7:0] hex_byte(string text, int unsigned k);
    return 8'(nibble(text[2*k]) * 16 + nibble(text[2*k+1]));
  endfunction

  // Read the expected log
  initial begin
    string dir;
    string line;
    string kind;
    string text;
    int fd;
    int unsigned a;
    int unsigned b;
    int unsigned c;
    int unsigned d;
    addr_t addr;
    dir = ".";
    void'($value$plusargs("imgdir=%s", dir));
    fd = $fopen({dir, "/wlog.txt"}, "r");
    if (fd != 0) begin
      active = 1'b1;
      while ($fgets(
          line, fd
      )) begin
        if ($sscanf(line, "%s", kind) != 1) continue;
        case (kind)
          "J": begin
            void'($sscanf(line, "%s %d %d %h %d %d", kind, a, b, addr, c, d));
            job_mode[a]   = b;
            job_record[a] = addr;
            job_slot[a]   = c;
            job_bags[a]   = d;
          end
          "S": begin
            void'($sscanf(line, "%s %h %d %d %s", kind, addr, a, b, text));
            seg_at[addr] = seg_addr.size();
            for (addr_t l = addr & ~addr_t'(BusBytes - 1); l < addr + a; l += BusBytes)
            line_segs[l].push_back(seg_addr.size());
            seg_addr.push_back(addr);
            seg_len.push_back(a);
            seg_open.push_back(b != 0);
            seg_init.push_back(text);
            seg_first.push_back(ent_data.size());
            seg_entries.push_back(0);
            seg_seen.push_back(0);
            seg_wrong.push_back(1'b0);
          end
          "V": begin
            void'($sscanf(line, "%s %d %d %d %s", kind, a, b, c, text));
            ent_job.push_back(a);
            ent_bag.push_back(b);
            ent_pos.push_back(c);
            ent_data.push_back(text);
            seg_entries[seg_entries.size()-1]++;
          end
          default: fail($sformatf("write log: unknown line '%s'", kind));
        endcase
      end
      $fclose(fd);
      $display("TB: write log: %0d segments, %0d expected writes", seg_addr.size(),
               ent_data.size());
    end
  end

  // Compare one answered burst with the next expected write of its segment
  function automatic void record(burst_t burst);
    addr_t first;
    addr_t last;
    int unsigned bytes;
    int unsigned k;
    int unsigned n;
    logic [7:0] got[$];
    first = '1;
    last  = '0;
    bytes = 0;
    foreach (burst.beats[i]) begin
      for (int unsigned j = 0; j < BusBytes; j++) begin
        if (burst.beats[i].strb[j]) begin
          addr_t a;
          a = (burst.addr & ~addr_t'(BusBytes - 1)) + addr_t'(i * BusBytes + j);
          if (bytes == 0) first = a;
          last = a;
          bytes++;
          got.push_back(burst.beats[i].data[8*j+:8]);
        end
      end
    end
    if (bytes == 0) return;

    // A write that starts inside a segment without being that segment's write
    if (!seg_at.exists(first)) begin
      for (addr_t l = first & ~addr_t'(BusBytes - 1); l <= last; l += BusBytes) begin
        if (!line_segs.exists(l)) continue;
        for (int unsigned s = 0; s < line_segs[l].size(); s++) begin
          k = line_segs[l][s];
          for (int unsigned j = 0; j < bytes; j++) begin
            if (first + j >= seg_addr[k] && first + j < seg_addr[k] + seg_len[k] && !seg_open[k]) begin
              fail($sformatf(
                   "write log: burst at %h writes %h, inside the segment at %h",
                   burst.addr,
                   first + j,
                   seg_addr[k]
                   ));
              return;
            end
          end
        end
      end
      untracked++;
      return;
    end

    k = seg_at[first];
    if (bytes != seg_len[k] || last != first + seg_len[k] - 1) begin
      fail($sformatf(
           "write log: write at %h of %0d bytes does not cover its segment of %0d bytes",
           first,
           bytes,
           seg_len[k]
           ));
      return;
    end
    n = seg_seen[k];
    seg_seen[k]++;
    checked++;
    if (n >= seg_entries[k]) begin
      if (!seg_open[k])
        fail($sformatf("write log: write %0d at %h, only %0d expected", n + 1, first, seg_entries[k]
             ));
      return;
    end
    if (seg_wrong[k]) return;
    n += seg_first[k];
    for (int unsigned j = 0; j < bytes; j++) begin
      if (got[j] !== hex_byte(ent_data[n], j)) begin
        seg_wrong[k] = 1'b1;
        fail($sformatf(
             "write log: write %0d at %h (job %0d bag %0d position %0d): byte %0d is %h, expected %h",
             seg_seen[k],
             first,
             ent_job[n],
             ent_bag[n],
             ent_pos[n],
             j,
             got[j],
             hex_byte(
                 ent_data[n], j
             )
             ));
        return;
      end
    end
  endfunction

  // Follow bursts from AW to B; a write is in effect once its B arrives with OKAY
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_bursts.delete();
      sent.delete();
    end else if (active) begin
      if (rsp_i.b_valid && req_i.b_ready) begin
        if (!sent.exists(rsp_i.b.id)) begin
          fail($sformatf("write log: B for ID %0d without a burst", rsp_i.b.id));
        end else begin
          if (rsp_i.b.resp == 2'b00) record(sent[rsp_i.b.id]);
          sent.delete(rsp_i.b.id);
        end
      end
      if (req_i.aw_valid && rsp_i.aw_ready) begin
        burst_t burst;
        burst.id   = req_i.aw.id;
        burst.addr = req_i.aw.addr;
        burst.len  = req_i.aw.len;
        open_bursts.push_back(burst);
      end
      if (req_i.w_valid && rsp_i.w_ready && open_bursts.size() != 0) begin
        beat_t beat;
        beat.data = req_i.w.data;
        beat.strb = req_i.w.strb;
        open_bursts[0].beats.push_back(beat);
        if (open_bursts[0].beats.size() > open_bursts[0].len) begin
          sent[open_bursts[0].id] = open_bursts[0];
          void'(open_bursts.pop_front());
        end
      end
    end
  end

  // Cut of a job that software may abort: the position in its record, or past the end
  function automatic void job_cut(int unsigned job, output longint cut_bag, output longint cut_pos);
    logic [127:0] rec;
    for (int unsigned j = 0; j < 16; j++) rec[8*j+:8] = read_byte(job_record[job] + j);
    cut_bag = job_bags[job];
    cut_pos = 0;
    if (rec[31:16] != job_slot[job]) begin
      fail($sformatf(
           "write log: record %h of job %0d names slot %0d, expected %0d",
           job_record[job],
           job,
           rec[31:16],
           job_slot[job]
           ));
    end else if (rec[7:0] == 8'h06) begin
      if (rec[63:32] != rec[95:64] || rec[95:64] >= job_bags[job])
        fail($sformatf("write log: abort record %h of %0d bags inconsistent", rec, job_bags[job]));
      cut_bag = rec[95:64];
      cut_pos = rec[127:96];
    end else if (rec[7:0] != 8'h00 || rec[63:32] != job_bags[job] || rec[127:64] != 0) begin
      fail($sformatf("write log: record %h of job %0d is neither OK nor aborted", rec, job));
    end
    $display("TB: write log: job %0d record status %h, updates before bag %0d position %0d", job,
             rec[7:0], cut_bag, cut_pos);
  endfunction

  // At the end: every required write seen, none after a cut, and memory holding the last write
  final begin
    longint cut_bag[int unsigned];
    longint cut_pos[int unsigned];
    int unsigned bad;
    if (active) begin
      bad = 0;
      foreach (job_mode[j]) begin
        longint at_bag;
        longint at_pos;
        if (job_mode[j] == ModeCut) begin
          job_cut(j, at_bag, at_pos);
          cut_bag[j] = at_bag;
          cut_pos[j] = at_pos;
        end
      end
      foreach (seg_addr[k]) begin
        int unsigned need;
        int unsigned allow;
        int unsigned seen;
        bit stopped;
        need = 0;
        allow = 0;
        stopped = 1'b0;
        for (int unsigned e = 0; e < seg_entries[k]; e++) begin
          int unsigned n;
          int unsigned job;
          bit required;
          bit allowed;
          n = seg_first[k] + e;
          job = ent_job[n];
          required = 1'b1;
          allowed = 1'b1;
          if (job_mode.exists(job) && job_mode[job] == ModePrefix) required = 1'b0;
          if (job_mode.exists(job) && job_mode[job] == ModeCut) begin
            if (ent_bag[n] > cut_bag[job] || (ent_bag[n] == cut_bag[job] && ent_pos[n] >= cut_pos[job]))
            begin
              required = 1'b0;
              allowed  = 1'b0;
            end
          end
          if (!allowed) stopped = 1'b1;
          if (!stopped) allow = e + 1;
          if (required) need = e + 1;
        end
        seen = seg_seen[k];
        if (seen < need || (seen > allow && !seg_open[k])) begin
          bad++;
          fail($sformatf(
               "write log: segment %h saw %0d writes, expected %0d to %0d",
               seg_addr[k],
               seen,
               need,
               allow
               ));
        end else if (!seg_open[k]) begin
          string last;
          string next;
          bit same_last;
          bit same_next;
          last = seen == 0 ? seg_init[k] : ent_data[seg_first[k]+seen-1];
          next = seen < seg_entries[k] ? ent_data[seg_first[k]+seen] : last;
          same_last = 1'b1;
          same_next = 1'b1;
          for (int unsigned j = 0; j < seg_len[k]; j++) begin
            logic [7:0] value;
            value = read_byte(seg_addr[k] + j);
            if (value !== hex_byte(last, j)) same_last = 1'b0;
            if (value !== hex_byte(next, j)) same_next = 1'b0;
          end

          // A write without its B before a reset may have landed, so a prefix job allows the next value
          if (!same_last && !(same_next && seen < seg_entries[k] && job_mode.exists(
                  ent_job[seg_first[k]+seen]
              ) && job_mode[ent_job[seg_first[k]+seen]] == ModePrefix)) begin
            bad++;
            fail($sformatf(
                 "write log: segment %h does not hold its last write (%0d of %0d)",
                 seg_addr[k],
                 seen,
                 seg_entries[k]
                 ));
          end
        end
      end
      $display("TB: write log: %0d writes checked, %0d other writes, %0d segments wrong", checked,
               untracked, bad);
    end
  end

endmodule

// Bind into the training testbench
`ifdef CUR_TRAIN
bind tb_top tb_write_log u_write_log (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_i (wr_req),
    .rsp_i (wr_rsp)
);
`endif
