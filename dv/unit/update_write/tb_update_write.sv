// Update write merge testbench

module tb_update_write;

  import cur_pkg::*;
  import cur_update_pkg::*;

  localparam int unsigned Watchdog = 200_000;
  localparam int unsigned RowCmds = 300;
  localparam int unsigned StateWrites = 300;

  typedef struct {
    wcmd_t  cmd;
    wdata_t beats[$];
  } row_cmd_t;

  typedef struct {
    logic [HazW-1:0]  entry;
    logic [AddrW-1:0] addr;
    logic [FpW-1:0]   value;
  } state_write_t;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               halt = 1'b0;
  logic               row_cmd_valid = 1'b0;
  logic               row_cmd_ready;
  wcmd_t              row_cmd = '0;
  logic               row_data_valid = 1'b0;
  logic               row_data_ready;
  wdata_t             row_data = '0;
  logic               state_valid = 1'b0;
  logic               state_pop;
  logic   [ HazW-1:0] state_entry = '0;
  logic   [AddrW-1:0] state_addr = '0;
  logic   [  FpW-1:0] state_value = '0;
  logic               swallow_ready;
  logic               drop_ready;
  logic               wcmd_valid;
  logic               wcmd_ready = 1'b0;
  wcmd_t              wcmd;
  logic               wdata_valid;
  logic               wdata_ready = 1'b0;
  wdata_t             wdata;
  logic               busy;

  always #1 clk = ~clk;

  cur_update_ctl_write u_write (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .halt_i          (halt),
      .row_cmd_valid_i (row_cmd_valid),
      .row_cmd_ready_o (row_cmd_ready),
      .row_cmd_i       (row_cmd),
      .row_data_valid_i(row_data_valid),
      .row_data_ready_o(row_data_ready),
      .row_data_i      (row_data),
      .state_valid_i   (state_valid),
      .state_pop_o     (state_pop),
      .state_entry_i   (state_entry),
      .state_addr_i    (state_addr),
      .state_value_i   (state_value),
      .swallow_ready_o (swallow_ready),
      .swallow_i       (1'b1),
      .drop_ready_o    (drop_ready),
      .drop_i          (1'b1),
      .wcmd_valid_o    (wcmd_valid),
      .wcmd_ready_i    (wcmd_ready),
      .wcmd_o          (wcmd),
      .wdata_valid_o   (wdata_valid),
      .wdata_ready_i   (wdata_ready),
      .wdata_o         (wdata),
      .busy_o          (busy)
  );

  // Sources and the expected write stream
  row_cmd_t     rows              [$];
  wdata_t       row_beats         [$];
  state_write_t states            [$];
  wdata_t       expected          [$];
  int           errors = 0;
  int           issued_rows = 0;
  int           issued_states = 0;
  int           swallowed = 0;
  int           dropped = 0;
  int           gap_percent = 30;
  bit           held = 1'b0;

  function automatic wdata_t state_beat(state_write_t write);
    wdata_t beat;
    beat.data   = RowDataW'(write.value) << (8 * write.addr[5:0]);
    beat.last   = 1'b1;
    beat.poison = 1'b0;
    return beat;
  endfunction

  // Check every handshake at the clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (halt && wcmd_valid && !held) begin
        $error("write command %h issued while halted, not presented before the halt", wcmd.tag);
        errors++;
      end

      // Commands, issued or dropped after a halt
      if (wcmd_valid && wcmd_ready) begin
        if (wcmd.tag[WrTagW-1-:2] == WrTagState) begin
          if (!state_valid || !state_pop || states.size() == 0) begin
            $error("state write %h issued without its source", wcmd.tag);
            errors++;
          end else if (wcmd.addr !== states[0].addr || wcmd.bytes !== WrBytesW'(4) ||
                       wcmd.tag !== {WrTagState, states[0].entry}) begin
            $error("state write %h to %h, expected entry %h at %h", wcmd.tag, wcmd.addr,
                   states[0].entry, states[0].addr);
            errors++;
          end else begin
            expected.push_back(state_beat(states.pop_front()));
            issued_states++;
          end
        end else if (!row_cmd_valid || !row_cmd_ready || rows.size() == 0) begin
          $error("row write %h issued without its source", wcmd.tag);
          errors++;
        end else if (wcmd !== rows[0].cmd) begin
          $error("row write %h to %h, expected %h to %h", wcmd.tag, wcmd.addr, rows[0].cmd.tag,
                 rows[0].cmd.addr);
          errors++;
        end else begin
          foreach (rows[0].beats[k]) expected.push_back(rows[0].beats[k]);
          void'(rows.pop_front());
          issued_rows++;
        end
      end
      if (row_cmd_valid && row_cmd_ready && !(wcmd_valid && wcmd_ready && wcmd.tag[WrTagW-1-:2] ==
                                              WrTagRow)) begin
        if (!halt) begin
          $error("row write %h taken without a halt and not issued", row_cmd.tag);
          errors++;
        end
        void'(rows.pop_front());
        swallowed++;
      end
      if (state_valid && state_pop && !(wcmd_valid && wcmd_ready &&
                                        wcmd.tag[WrTagW-1-:2] == WrTagState)) begin
        if (!halt) begin
          $error("state write of entry %h dropped without a halt", state_entry);
          errors++;
        end
        void'(states.pop_front());
        dropped++;
      end

      // Data beats in command order
      if (row_data_valid && row_data_ready) void'(row_beats.pop_front());
      if (wdata_valid && wdata_ready) begin
        if (expected.size() == 0) begin
          $error("data beat with no command issued for it");
          errors++;
        end else if (wdata !== expected[0]) begin
          $error("data beat %h last %b, expected %h last %b", wdata.data[63:0], wdata.last,
                 expected[0].data[63:0], expected[0].last);
          errors++;
          void'(expected.pop_front());
        end else begin
          void'(expected.pop_front());
        end
      end
      held = wcmd_valid && !wcmd_ready;
    end else begin
      held = 1'b0;
    end
  end

  // Drive the sources and the sinks with random gaps, holding each offer until it is taken
  always @(negedge clk) begin
    if (rows.size() != 0 && (row_cmd_valid || $urandom_range(0, 99) >= gap_percent)) begin
      row_cmd_valid = 1'b1;
      row_cmd = rows[0].cmd;
    end else begin
      row_cmd_valid = 1'b0;
    end
    if (row_beats.size() != 0 && (row_data_valid || $urandom_range(0, 99) >= gap_percent)) begin
      row_data_valid = 1'b1;
      row_data = row_beats[0];
    end else begin
      row_data_valid = 1'b0;
    end
    if (states.size() != 0 && (state_valid || $urandom_range(0, 99) >= gap_percent)) begin
      state_valid = 1'b1;
      state_entry = states[0].entry;
      state_addr  = states[0].addr;
      state_value = states[0].value;
    end else begin
      state_valid = 1'b0;
    end
    wcmd_ready  = $urandom_range(0, 99) >= gap_percent;
    wdata_ready = $urandom_range(0, 99) >= gap_percent;
  end

  // Fill the sources with random row writes of one to four beats and state words
  task automatic fill();
    row_cmd_t row;
    state_write_t write;
    int beats;
    for (int i = 0; i < RowCmds; i++) begin
      beats = $urandom_range(1, 4);
      row.cmd.addr = {$urandom, $urandom} & ~AddrW'(63);
      row.cmd.bytes = WrBytesW'(64 * beats);
      row.cmd.tag = {WrTagRow, 8'(i)};
      row.beats.delete();
      for (int k = 0; k < beats; k++) begin
        wdata_t beat;
        for (int w = 0; w < RowDataW / 32; w++) beat.data[32*w+:32] = $urandom;
        beat.last   = k == beats - 1;
        beat.poison = $urandom_range(0, 3) == 0;
        row.beats.push_back(beat);
        row_beats.push_back(beat);
      end
      rows.push_back(row);
    end
    for (int i = 0; i < StateWrites; i++) begin
      write.entry = HazW'($urandom);
      write.addr  = {$urandom, $urandom} & ~AddrW'(3);
      write.value = $urandom;
      states.push_back(write);
    end
  endtask

  // One run from reset; a negative halt cycle means no halt
  task automatic run(string name, int halt_at);
    int cycle = 0;
    rst_n = 1'b0;
    halt  = halt_at == 0;
    rows.delete();
    row_beats.delete();
    states.delete();
    expected.delete();
    issued_rows = 0;
    issued_states = 0;
    swallowed = 0;
    dropped = 0;
    fill();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while ((rows.size() != 0 || states.size() != 0 || row_beats.size() != 0 ||
            expected.size() != 0 || busy) && cycle < Watchdog) begin
      @(negedge clk);
      cycle++;
      if (cycle == halt_at) halt = 1'b1;
    end
    if (cycle >= Watchdog) begin
      $error("%s: watchdog, %0d rows, %0d state writes and %0d beats left", name, rows.size(),
             states.size(), expected.size());
      errors++;
    end
    if (halt_at < 0 && (swallowed != 0 || dropped != 0)) begin
      $error("%s: %0d rows swallowed and %0d state writes dropped without a halt", name, swallowed,
             dropped);
      errors++;
    end
    $display(
        "[%s] %0d rows and %0d state writes issued, %0d rows swallowed, %0d dropped, %0d cycles",
        name, issued_rows, issued_states, swallowed, dropped, cycle);
  endtask

  initial begin
    int halt_at;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 30;
    run("no_halt", -1);
    halt_at = $urandom_range(100, 700);
    run("halt_mid", halt_at);
    run("halt_from_reset", 0);
    run("no_halt_after", -1);
    if (errors == 0) $display("PASS");
    else $error("FAIL: update write merge, %0d errors", errors);
    $finish;
  end

endmodule
