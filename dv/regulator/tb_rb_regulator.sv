// Unit testbench of the bandwidth regulators against a token-bucket model of the interface specification.
`timescale 1ns / 1ps

module tb_rb_regulator;
  import rb_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int ONE_LINE = 256;
  localparam int FLOOR = -8192;
  localparam int RATE_MAX = 512;
  localparam int BURST_MIN = 32;
  localparam int TRACKER_OVERSHOOT = 5;  // lines past B + W x R / 256 with Atomics
  localparam rb_bw_ctrl_t CTRL_RESET = '{burst: 10'd32, rate: 10'd512, enable: 1'b0};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // DUT SIGNALS
  rb_bw_ctrl_t [PARTITIONS-1:0]                 ctrl;
  logic        [PARTITIONS-1:0]                 rd_line = '0;
  logic        [PARTITIONS-1:0][           1:0] wr_lines = '0;
  logic                                         bi_write = 1'b0;
  logic        [    PART_W-1:0]                 bi_write_part = '0;
  logic        [PARTITIONS-1:0]                 waiting = '0;
  logic        [PARTITIONS-1:0]                 open;
  logic        [PARTITIONS-1:0]                 wait_flag;
  logic        [PARTITIONS-1:0][BW_COUNT_W-1:0] reads;
  logic        [PARTITIONS-1:0][BW_COUNT_W-1:0] writes;
  logic        [PARTITIONS-1:0][BW_COUNT_W-1:0] throttled;

  rb_regulator u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctrl_i         (ctrl),
      .rd_line_i      (rd_line),
      .wr_lines_i     (wr_lines),
      .bi_write_i     (bi_write),
      .bi_write_part_i(bi_write_part),
      .waiting_i      (waiting),
      .open_o         (open),
      .wait_o         (wait_flag),
      .reads_o        (reads),
      .writes_o       (writes),
      .throttled_o    (throttled)
  );

  // CHECKING
  int failures = 0;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      failures++;
      $error("%s", what);
      if (failures >= 50) $fatal(1, "FAIL rb_regulator: stopped after %0d failed checks", failures);
    end
  endfunction

  // REFERENCE MODEL
  // The bucket of every partition, updated at each rising edge from the
  // inputs of the cycle. The line counters see a charge one cycle late,
  // because the regulator registers the charges once more for them.
  function automatic int rate_of(rb_bw_ctrl_t c);
    if (c.rate == 0) return 1;
    if (int'(c.rate) > RATE_MAX) return RATE_MAX;
    return int'(c.rate);
  endfunction

  function automatic int burst_of(rb_bw_ctrl_t c);
    return int'(c.burst) < BURST_MIN ? BURST_MIN : int'(c.burst);
  endfunction

  int          model_level     [PARTITIONS];
  bit          model_enabled   [PARTITIONS];
  bit          model_open      [PARTITIONS];
  bit          model_wait      [PARTITIONS];
  bit   [31:0] model_reads     [PARTITIONS];
  bit   [31:0] model_writes    [PARTITIONS];
  bit   [31:0] model_throttled [PARTITIONS];
  int          pending_reads   [PARTITIONS];
  int          pending_writes  [PARTITIONS];
  int          cycle = 0;

  // events seen by the model, for the end-of-test report
  int          floor_cycles = 0;
  int          gate_closings = 0;
  int          bi_below_zero = 0;
  int          top_cycles = 0;

  function automatic void model_reset();
    for (int p = 0; p < PARTITIONS; p++) begin
      model_level[p] = BURST_MIN * ONE_LINE;
      model_enabled[p] = 1'b0;
      model_open[p] = 1'b1;
      model_wait[p] = 1'b0;
      model_reads[p] = '0;
      model_writes[p] = '0;
      model_throttled[p] = '0;
      pending_reads[p] = 0;
      pending_writes[p] = 0;
    end
  endfunction

  always @(negedge rst_n) model_reset();

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      for (int p = 0; p < PARTITIONS; p++) begin
        automatic int rate = rate_of(ctrl[p]);
        automatic int top = burst_of(ctrl[p]) * ONE_LINE;
        automatic int bi_here = int'(bi_write && bi_write_part == PART_W'(p));
        automatic int lines = int'(rd_line[p]) + int'(wr_lines[p]) + bi_here;
        automatic int base;
        automatic int sum;
        automatic int next;

        if (ctrl[p].enable) begin
          base = model_enabled[p] ? model_level[p] : top;
          sum  = base + rate - ONE_LINE * lines;
          next = sum;
          if (sum > top) next = top;
          if (sum < FLOOR) begin
            next = FLOOR;
            floor_cycles++;
          end
          if (bi_here != 0 && base >= 0 && next < 0) bi_below_zero++;
          if (top == 1023 * ONE_LINE && rate == RATE_MAX && base == top) top_cycles++;
        end else begin
          next = top;
        end

        model_reads[p] += 32'(pending_reads[p]);
        model_writes[p] += 32'(pending_writes[p]);
        model_throttled[p] += 32'(model_wait[p]);
        pending_reads[p] = int'(rd_line[p]);
        pending_writes[p] = int'(wr_lines[p]) + bi_here;

        if (model_open[p] && !(!ctrl[p].enable || next >= ONE_LINE)) gate_closings++;
        model_level[p] = next;
        model_open[p] = !ctrl[p].enable || next >= ONE_LINE;
        model_wait[p] = ctrl[p].enable && waiting[p];
        model_enabled[p] = ctrl[p].enable;
      end
    end
  end

  // Every output and the level itself, at every falling edge.
  bit checking = 1'b1;

  always @(negedge clk) begin
    if (rst_n && checking) begin
      for (int p = 0; p < PARTITIONS; p++) begin
        automatic int level = int'($signed(u_dut.level_q[p]));
        check(level == model_level[p], $sformatf(
              "cycle %0d partition %0d: level %0d, expected %0d", cycle, p, level, model_level[p]));
        check(open[p] === model_open[p], $sformatf(
              "cycle %0d partition %0d: gate %0b, expected %0b", cycle, p, open[p], model_open[p]));
        check(wait_flag[p] === model_wait[p], $sformatf(
              "cycle %0d partition %0d: wait flag %0b, expected %0b", cycle, p, wait_flag[p],
              model_wait[p]));
        check(reads[p] === model_reads[p], $sformatf(
              "cycle %0d partition %0d: BW_READS %0d, expected %0d", cycle, p, reads[p],
              model_reads[p]));
        check(writes[p] === model_writes[p], $sformatf(
              "cycle %0d partition %0d: BW_WRITES %0d, expected %0d", cycle, p, writes[p],
              model_writes[p]));
        check(throttled[p] === model_throttled[p], $sformatf(
              "cycle %0d partition %0d: BW_THROTTLED %0d, expected %0d", cycle, p, throttled[p],
              model_throttled[p]));
      end
    end
  end

  // GUARANTEE
  // Over any window in which a regulator stays enabled with unchanged fields,
  // the tracker lines are at most B + W x R / 256 + 5 when every charge
  // follows a pick that saw the gate open. The window starts at the cycle
  // after a change. In counts of 1/256 line the check is
  // 256 x C(e) - e x R - min over s of (256 x C(s) - s x R) <= 256 x B + 1280.
  bit               guarantee_on = 1'b0;
  rb_bw_ctrl_t      window_ctrl         [PARTITIONS];
  bit               window_open         [PARTITIONS];
  longint           window_lines        [PARTITIONS];
  longint           window_cycles       [PARTITIONS];
  longint           window_low          [PARTITIONS];
  longint           window_most         [PARTITIONS];  // largest excess seen, in counts
  int               window_longest = 0;

  always @(posedge clk) begin
    for (int p = 0; p < PARTITIONS; p++) begin
      if (!rst_n || !guarantee_on || !ctrl[p].enable || !window_open[p] ||
          ctrl[p] != window_ctrl[p]) begin
        window_open[p] = rst_n && guarantee_on && ctrl[p].enable;
        window_ctrl[p] = ctrl[p];
        window_lines[p] = 0;
        window_cycles[p] = 0;
        window_low[p] = 0;
      end else begin
        automatic longint rate = longint'(rate_of(ctrl[p]));
        automatic longint room = longint'(burst_of(ctrl[p]) + TRACKER_OVERSHOOT) * ONE_LINE;
        automatic longint term;
        window_lines[p] += longint'(rd_line[p]) + longint'(wr_lines[p]);
        window_cycles[p]++;
        term = ONE_LINE * window_lines[p] - window_cycles[p] * rate;
        check(term - window_low[p] <= room, $sformatf(
              "cycle %0d partition %0d: %0d tracker lines in a window, over the guarantee by %0d/256",
              cycle, p, window_lines[p], term - window_low[p] - room));
        if (term - window_low[p] - room > window_most[p]) window_most[p] = term - window_low[p] - room;
        if (term < window_low[p]) window_low[p] = term;
        if (window_cycles[p] > window_longest) window_longest = int'(window_cycles[p]);
      end
    end
  end

  // STIMULUS
  // The knobs set the odds of each input per cycle. In pick mode a tracker
  // line is charged only in a cycle after one in which the gate was open,
  // as the schedulers' picks are, and a partition with demand and a closed
  // gate reports a waiting tracker.
  bit          traffic_on = 1'b0;
  bit          picks_only = 1'b0;
  int          read_percent = 50;
  int          write_percent = 30;
  int          atomic_percent = 10;
  int          bi_percent = 5;
  int          demand_percent = 80;
  int          ctrl_permille = 0;  // random BW_CTRL writes per partition
  logic [PARTITIONS-1:0] open_before = '1;  // gate in the previous cycle
  logic [PARTITIONS-1:0] demand = '0;

  function automatic rb_bw_ctrl_t random_ctrl();
    rb_bw_ctrl_t c;
    c.enable = $urandom_range(3) != 0;
    case ($urandom_range(5))
      0: c.rate = 10'($urandom_range(2));
      1: c.rate = 10'($urandom_range(1023, 500));
      default: c.rate = 10'($urandom_range(64, 1));
    endcase
    case ($urandom_range(4))
      0: c.burst = 10'($urandom_range(33));
      1: c.burst = 10'($urandom_range(1023, 1000));
      default: c.burst = 10'($urandom_range(128, 30));
    endcase
    return c;
  endfunction

  always @(negedge clk) begin
    if (rst_n && traffic_on) begin
      for (int p = 0; p < PARTITIONS; p++) begin
        automatic bit may_charge = !picks_only || open_before[p];
        demand[p] = $urandom_range(99) < demand_percent;
        rd_line[p] = may_charge && demand[p] && $urandom_range(99) < read_percent;
        wr_lines[p] = 2'(may_charge && demand[p] && $urandom_range(99) < write_percent);
        if (rd_line[p] && $urandom_range(99) < atomic_percent) wr_lines[p] += 2'd1;
        waiting[p] = picks_only ? demand[p] && !open[p] : $urandom_range(3) == 0;
        if (ctrl_permille != 0 && $urandom_range(999) < ctrl_permille) ctrl[p] = random_ctrl();
      end
      bi_write = $urandom_range(99) < bi_percent;
      bi_write_part = PART_W'($urandom());
    end
    open_before = open;
  end

  function automatic void inputs_idle();
    rd_line  = '0;
    wr_lines = '0;
    bi_write = 1'b0;
    waiting  = '0;
  endfunction

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Drives one cycle of charges for partition p from the falling edge this is called at.
  task automatic charge(input int p, input bit read, input int write, input bit bi);
    rd_line[p] = read;
    wr_lines[p] = 2'(write);
    bi_write = bi;
    bi_write_part = PART_W'(p);
    @(negedge clk);
    rd_line[p] = 1'b0;
    wr_lines[p] = '0;
    bi_write = 1'b0;
  endtask

  function automatic int level_of(int p);
    return int'($signed(u_dut.level_q[p]));
  endfunction

  // TESTS
  task automatic test_reset_values();
    check(open === '1 && wait_flag === '0, "gates or wait flags not at reset values in reset");
    check(reads === '0 && writes === '0 && throttled === '0, "counters not zero in reset");
    for (int p = 0; p < PARTITIONS; p++) begin
      check(level_of(p) == BURST_MIN * ONE_LINE, $sformatf(
            "partition %0d: level %0d in reset, expected 32 lines", p, level_of(p)));
    end

    // charges in the first cycle after reset count, with every regulator disabled
    @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);
    rd_line = 8'hA5;
    wr_lines[3] = 2'd2;
    waiting = '1;
    @(negedge clk);
    inputs_idle();
    idle(3);
    check(reads[0] == 1 && reads[1] == 0 && writes[3] == 2 && throttled == '0,
          "charges of the first cycle after reset not counted, or a wait flag set while disabled");
    check(open === '1, "a disabled regulator closed its gate");
  endtask

  // RATE 8 and BURST 32: 32 lines at once close the gate, and it reopens
  // after 256 / 8 cycles per missing line.
  task automatic test_gate_closes();
    localparam int P = 1;
    int closed_at;
    int opened_at;
    ctrl[P] = '{burst: 10'd32, rate: 10'd8, enable: 1'b1};
    @(negedge clk);
    check(open[P] && level_of(P) == 32 * ONE_LINE, "enable did not start from a full bucket");
    repeat (10) charge(P, 1'b1, 2, 1'b0);
    charge(P, 1'b1, 0, 1'b0);
    check(open[P], "gate closed with two lines left");
    charge(P, 1'b1, 0, 1'b0);
    closed_at = cycle;
    check(!open[P], "gate still open after 32 lines");
    waiting[P] = 1'b1;
    while (!open[P] && cycle < closed_at + 100) @(negedge clk);
    opened_at = cycle;
    waiting[P] = 1'b0;
    check(opened_at - closed_at == 20, $sformatf(
          "gate reopened after %0d cycles, expected 20", opened_at - closed_at));
    idle(2);
    check(throttled[P] >= 18, $sformatf("BW_THROTTLED %0d after a closed gate", throttled[P]));
  endtask

  // RATE 0 acts as 1, and values above 512 act as 512.
  task automatic test_rate_limits();
    localparam int P = 2;
    int start;
    ctrl[P] = '{burst: 10'd0, rate: 10'd0, enable: 1'b1};
    @(negedge clk);
    check(level_of(P) == 32 * ONE_LINE, "BURST 0 does not act as 32");
    repeat (11) charge(P, 1'b1, 2, 1'b0);
    check(!open[P] && level_of(P) == -1 * ONE_LINE + 11, $sformatf(
          "level %0d after 33 lines at RATE 0", level_of(P)));
    start = cycle;
    while (!open[P] && cycle < start + 1000) @(negedge clk);
    check(cycle - start == 501, $sformatf("gate reopened after %0d cycles at RATE 0", cycle - start));

    for (int r = 0; r < 3; r++) begin
      int written = (r == 0) ? 513 : (r == 1) ? 600 : 1023;
      ctrl[P] = '{burst: 10'd40, rate: 10'(written), enable: 1'b1};
      idle(60);
      check(level_of(P) == 40 * ONE_LINE, $sformatf("level not full at RATE %0d", written));
      repeat (20) charge(P, 1'b1, 1, 1'b0);
      check(level_of(P) == 40 * ONE_LINE, $sformatf(
            "two lines per cycle drained the level at RATE %0d", written));
      repeat (20) charge(P, 1'b1, 2, 1'b0);
      check(level_of(P) == 20 * ONE_LINE, $sformatf(
            "level %0d after three lines per cycle at RATE %0d", level_of(P), written));
      ctrl[P].enable = 1'b0;
      @(negedge clk);
    end
  endtask

  // The largest burst at the top rate stays at 1023 lines, where a 19-bit sum would wrap.
  task automatic test_largest_burst();
    localparam int P = 4;
    int top_before = top_cycles;
    ctrl[P] = '{burst: 10'd1023, rate: 10'd512, enable: 1'b1};
    idle(20);
    check(level_of(P) == 1023 * ONE_LINE && open[P], "level or gate wrong at BURST 1023");
    ctrl[P].rate = 10'd1023;
    idle(5);
    check(level_of(P) == 1023 * ONE_LINE && open[P], "level wrapped at BURST 1023, RATE 1023");
    ctrl[P].rate = 10'd256;
    idle(5);
    check(level_of(P) == 1023 * ONE_LINE && open[P], "level wrapped at BURST 1023, RATE 256");
    ctrl[P].rate = 10'd512;
    repeat (10) charge(P, 1'b1, 2, 1'b0);
    check(level_of(P) == 1013 * ONE_LINE, "charges at BURST 1023");
    check(top_cycles > top_before, "no cycle at the top level and rate");

    // BURST 1 acts as 32
    ctrl[P] = '{burst: 10'd1, rate: 10'd8, enable: 1'b1};
    @(negedge clk);
    check(level_of(P) == 32 * ONE_LINE, $sformatf(
          "BURST 1 cut the level to %0d, expected 32 lines", level_of(P)));
    ctrl[P].enable = 1'b0;
    @(negedge clk);
  endtask

  // Back-invalidation writes take the level to the floor and no further.
  task automatic test_floor();
    localparam int P = 5;
    int floor_before = floor_cycles;
    int below_before = bi_below_zero;
    ctrl[P] = '{burst: 10'd32, rate: 10'd1, enable: 1'b1};
    @(negedge clk);
    repeat (31) charge(P, 1'b0, 0, 1'b1);
    check(open[P] && level_of(P) == 287, $sformatf("level %0d after 31 BI writes", level_of(P)));
    charge(P, 1'b0, 0, 1'b1);
    check(!open[P] && level_of(P) == 32, "32nd BI write did not close the gate");
    charge(P, 1'b0, 0, 1'b1);
    check(level_of(P) < 0, "33rd BI write did not take the level below zero");
    check(bi_below_zero > below_before, "no BI write took the level below zero");
    repeat (40) charge(P, 1'b1, 2, 1'b1);
    check(level_of(P) == FLOOR, $sformatf("level %0d after the floor", level_of(P)));
    check(floor_cycles > floor_before, "floor never cut a charge");
    idle(10);
    check(level_of(P) == FLOOR + 10, "level does not gain from the floor");
    check(writes[P] == 33 + 40 * 3, $sformatf("BW_WRITES %0d after the BI writes", writes[P]));

    // a disable fills the bucket at once
    ctrl[P].enable = 1'b0;
    @(negedge clk);
    check(open[P] && level_of(P) == 32 * ONE_LINE, "disable did not fill the bucket");
  endtask

  // Every field written while charges come and trackers wait.
  task automatic test_changes_under_charges();
    localparam int P = 6;
    ctrl[P] = '{burst: 10'd40, rate: 10'd16, enable: 1'b1};
    rd_line[P] = 1'b1;
    wr_lines[P] = 2'd1;
    waiting[P] = 1'b1;
    repeat (30) @(negedge clk);
    check(!open[P] && wait_flag[P], "gate open or no wait flag under steady charges");

    // RATE while waiting
    ctrl[P].rate = 10'd64;
    repeat (5) @(negedge clk);
    ctrl[P].rate = 10'd0;
    repeat (5) @(negedge clk);

    // BURST raised while waiting, then cut below the level
    ctrl[P].burst = 10'd200;
    inputs_idle();
    waiting[P] = 1'b1;
    repeat (200) @(negedge clk);
    ctrl[P].rate = 10'd512;
    repeat (150) @(negedge clk);
    check(level_of(P) == 200 * ONE_LINE, "raised BURST not reached");
    ctrl[P].burst = 10'd50;
    @(negedge clk);
    check(level_of(P) == 50 * ONE_LINE, "lowered BURST did not cut the level");

    // disable while waiting clears the flag in the next cycle
    ctrl[P].rate = 10'd8;
    rd_line[P] = 1'b1;
    wr_lines[P] = 2'd2;
    repeat (30) @(negedge clk);
    check(wait_flag[P], "no wait flag before the disable");
    ctrl[P].enable = 1'b0;
    @(negedge clk);
    check(!wait_flag[P] && open[P], "disable left the wait flag set or the gate closed");
    repeat (5) @(negedge clk);
    check(!wait_flag[P], "wait flag set while disabled");

    // enable under charges with a new BURST in the same write
    ctrl[P] = '{burst: 10'd64, rate: 10'd8, enable: 1'b1};
    @(negedge clk);
    check(level_of(P) == 64 * ONE_LINE + 8 - 3 * ONE_LINE, $sformatf(
          "enable with a new BURST under charges: level %0d", level_of(P)));
    inputs_idle();
    ctrl[P].enable = 1'b0;
    @(negedge clk);
  endtask

  // Counters wrap at 2^32. They are set next to the wrap by force.
  logic [PARTITIONS-1:0][31:0] preset_reads;
  logic [PARTITIONS-1:0][31:0] preset_writes;
  logic [PARTITIONS-1:0][31:0] preset_throttled;

  task automatic test_counter_wrap();
    inputs_idle();
    idle(4);
    for (int p = 0; p < PARTITIONS; p++) begin
      model_reads[p] = 32'hFFFF_FFFF - 32'(p);
      model_writes[p] = 32'hFFFF_FFFE - 32'(p);
      model_throttled[p] = 32'hFFFF_FFFF - 32'(p);
      preset_reads[p] = model_reads[p];
      preset_writes[p] = model_writes[p];
      preset_throttled[p] = model_throttled[p];
    end
    checking = 1'b0;
    force u_dut.reads_q = preset_reads;
    force u_dut.writes_q = preset_writes;
    force u_dut.throttled_q = preset_throttled;
    @(negedge clk);
    release u_dut.reads_q;
    release u_dut.writes_q;
    release u_dut.throttled_q;
    checking = 1'b1;
    for (int p = 0; p < PARTITIONS; p++) ctrl[p].enable = 1'b1;
    rd_line = '1;
    wr_lines = {PARTITIONS{2'd2}};
    bi_write = 1'b1;
    bi_write_part = PART_W'(0);
    waiting = '1;
    repeat (4) @(negedge clk);
    inputs_idle();
    idle(4);
    check(reads[0] == 32'h0000_0003 && writes[0] == 32'h0000_000A && throttled[0] == 32'h3,
          $sformatf("counters of partition 0 after the wrap: %0h %0h %0h", reads[0], writes[0],
                    throttled[0]));
    for (int p = 0; p < PARTITIONS; p++) ctrl[p] = CTRL_RESET;
    @(negedge clk);
  endtask

  // Random charges and fields, first against the model alone, then with the
  // guarantee checked on picks that follow the gate.
  task automatic test_random(input int cycles, input bit picks, input int permille,
                             input string what);
    int closings_before = gate_closings;
    picks_only = picks;
    guarantee_on = picks;
    ctrl_permille = permille;
    traffic_on = 1'b1;
    idle(cycles);
    traffic_on = 1'b0;
    guarantee_on = 1'b0;
    inputs_idle();
    idle(3);
    $display("%s: %0d cycles, %0d gate closings", what, cycles, gate_closings - closings_before);
    check(gate_closings > closings_before, {what, ": no gate closed"});
  endtask

  task automatic test_reset_in_traffic();
    for (int p = 0; p < PARTITIONS; p++) ctrl[p] = '{burst: 10'd33, rate: 10'd5, enable: 1'b1};
    picks_only = 1'b0;
    ctrl_permille = 0;
    traffic_on = 1'b1;
    idle(200);
    check(open !== '1, "no gate closed before the reset");
    #2 rst_n = 1'b0;
    traffic_on = 1'b0;
    inputs_idle();
    for (int p = 0; p < PARTITIONS; p++) ctrl[p] = CTRL_RESET;
    #1;
    check(open === '1 && wait_flag === '0 && reads === '0 && writes === '0 && throttled === '0,
          "outputs not at reset values in a reset under traffic");
    idle(3);

    // an enable and charges in the first cycle after the reset
    @(posedge clk);
    #1 rst_n = 1'b1;
    ctrl[0] = '{burst: 10'd32, rate: 10'd8, enable: 1'b1};
    rd_line[0] = 1'b1;
    wr_lines[0] = 2'd2;
    waiting[0] = 1'b1;
    @(negedge clk);
    @(negedge clk);
    inputs_idle();
    check(level_of(0) == 32 * ONE_LINE + 8 - 3 * ONE_LINE, $sformatf(
          "level %0d after an enable and three lines in the first cycle out of reset", level_of(0)));
    idle(3);
    check(reads[0] == 1 && writes[0] == 2 && throttled[0] == 1, $sformatf(
          "counters after the first cycles out of reset: %0d %0d %0d", reads[0], writes[0],
          throttled[0]));
  endtask

  initial begin
    for (int p = 0; p < PARTITIONS; p++) begin
      ctrl[p] = CTRL_RESET;
      window_most[p] = -1_000_000;
    end
    model_reset();
    idle(3);
    test_reset_values();
    test_gate_closes();
    test_rate_limits();
    test_largest_burst();
    test_floor();
    test_changes_under_charges();
    test_random(20000, 1'b0, 20, "random charges and fields");
    test_random(40000, 1'b1, 2, "picks behind the gate");
    test_random(20000, 1'b1, 0, "picks behind the gate, fields held");
    test_counter_wrap();
    test_reset_in_traffic();

    $display("model: %0d cycles at the floor, %0d BI writes below zero, longest window %0d",
             floor_cycles, bi_below_zero, window_longest);
    for (int p = 0; p < PARTITIONS; p++) begin
      $display("partition %0d: closest approach to the guarantee %0d/256 lines", p,
               window_most[p]);
    end
    if (failures == 0) begin
      $display("PASS rb_regulator");
    end else begin
      $display("FAIL rb_regulator: %0d checks failed", failures);
      $fatal(1, "rb_regulator test failed");
    end
    $finish;
  end

  initial begin
    #20_000_000;
    $display("FAIL rb_regulator: timeout");
    $fatal(1, "timeout");
  end

endmodule
