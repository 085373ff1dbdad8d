// Register block test against the register and error tables of the slice interface specification.
`timescale 1ns / 1ps

module tb_rb_regs;
  import rb_pkg::*;

  localparam int ERR_SOURCES = 8;
  localparam int OCCUPANCY_W = $clog2(REQ_ENTRIES + 1);
  localparam int STAT_COUNTERS = 2 * PARTITIONS;
  localparam int HALF_PERIOD = 5;
  localparam int SAMPLE_DELAY = 4;  // after a falling edge, one unit before the rising edge
  localparam int MAX_LATENCY = 8;  // cycles the test allows from an input to its register
  localparam longint unsigned LOW_WRAP = 64'h1_0000_0000;

  // register addresses and fields as the specification gives them
  localparam logic [11:0] STATUS = 12'h000;
  localparam logic [11:0] IRQ_ENABLE = 12'h004;
  localparam logic [11:0] ERR_FIRST = 12'h008;
  localparam logic [11:0] ERR_INFO = 12'h00C;
  localparam logic [11:0] ERR_COUNT = 12'h010;
  localparam logic [11:0] ECC_INJECT = 12'h014;
  localparam logic [11:0] SCRUB_CTRL = 12'h018;
  localparam logic [11:0] SCRUB_INTERVAL = 12'h01C;
  localparam logic [11:0] SCRUB_SET = 12'h020;
  localparam logic [11:0] SCRUB_PASSES = 12'h024;
  localparam logic [11:0] PART_WEIGHT = 12'h040;
  localparam logic [11:0] PART_CAP = 12'h060;
  localparam logic [11:0] AGENT_MAP = 12'h080;
  localparam logic [11:0] IO_MAP = 12'h0C0;
  localparam logic [11:0] STASH_CROSS = 12'h0C4;
  localparam logic [11:0] COUNTERS = 12'h100;
  localparam logic [11:0] STASH_PLACED = 12'h180;
  localparam logic [11:0] STASH_DECLINED = 12'h1A0;
  localparam logic [11:0] STASH_DROPPED = 12'h1C0;
  localparam logic [11:0] BW_CTRL = 12'h200;
  localparam logic [11:0] BW_READS = 12'h220;
  localparam logic [11:0] BW_WRITES = 12'h240;
  localparam logic [11:0] BW_THROTTLED = 12'h260;
  localparam logic [31:0] BW_CTRL_RESET = 32'h0020_2000;
  localparam logic [31:0] BW_CTRL_FIELDS = 32'h03FF_3FF1;
  localparam int STASH_KINDS = 3;  // placed, declined, dropped, in address order
  localparam int STASH_COUNTERS = STASH_KINDS * PARTITIONS;
  localparam int CODE_HIGH = 11;  // ERR_BAD_STASH
  localparam logic [31:0] PENDING_ALL = 32'h0000_0FFE;
  localparam int MAPPED_WORDS = 124;
  localparam logic [31:0] CLEAR = 32'h8000_0000;
  localparam logic [31:0] IRQ_ENABLE_RESET = 32'h0000_0014;
  localparam logic [31:0] ECC_INJECT_FIELDS = 32'h07FF_7FF3;
  localparam logic [31:0] SCRUB_INTERVAL_RESET_VALUE = 32'd256;
  localparam int SCRUB_INFO_BIT = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // DUT SIGNALS
  logic    [    SLICE_W-1:0]                  slice_id = 4'hB;
  logic                                       sweep_done = 1'b0;
  logic                                       psel = 1'b0;
  logic                                       penable = 1'b0;
  logic                                       pwrite = 1'b0;
  logic    [           11:0]                  paddr = '0;
  logic    [           31:0]                  pwdata = '0;
  logic    [           31:0]                  prdata;
  logic                                       pready;
  logic                                       pslverr;
  logic    [ERR_SOURCES-1:0]                  err_valid = '0;
  rb_err_t [ERR_SOURCES-1:0]                  err = '0;
  logic                                       irq;
  logic                                       inject_valid;
  logic    [      SET_W-1:0]                  inject_set;
  logic    [      WAY_W-1:0]                  inject_way;
  logic    [    FCODE_W-1:0]                  inject_mask;
  logic                                       inject_done = 1'b0;
  logic    [ PARTITIONS-1:0][            7:0] part_weight;
  logic    [ PARTITIONS-1:0][            8:0] part_cap;
  logic    [     AGENTS-1:0][     PART_W-1:0] agent_part;
  logic    [   IO_PORTS-1:0][     PART_W-1:0] io_part;
  logic                                       done_valid = 1'b0;
  logic    [     PART_W-1:0]                  done_partition = '0;
  logic    [ PARTITIONS-1:0][OCCUPANCY_W-1:0] occupancy = '0;
  logic    [ PARTITIONS-1:0]                  stash_cross;
  logic                                       stash_placed = 1'b0;
  logic                                       stash_declined = 1'b0;
  logic    [     PART_W-1:0]                  stash_answer_part = '0;
  logic    [            1:0]                  stash_dropped = '0;
  logic    [            1:0][     PART_W-1:0] stash_dropped_part = '0;
  logic                                       scrub_enable;
  logic    [           15:0]                  scrub_interval;
  logic                                       scrub_interval_write;
  logic    [      SET_W-1:0]                  scrub_set = '0;
  logic    [           31:0]                  scrub_passes = '0;
  rb_bw_ctrl_t [PARTITIONS-1:0]                 bw_ctrl;
  logic    [ PARTITIONS-1:0][           31:0] bw_reads = '0;
  logic    [ PARTITIONS-1:0][           31:0] bw_writes = '0;
  logic    [ PARTITIONS-1:0][           31:0] bw_throttled = '0;

  rb_regs #(
      .ERR_SOURCES(ERR_SOURCES)
  ) u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .slice_id_i            (slice_id),
      .sweep_done_i          (sweep_done),
      .apb_psel_i            (psel),
      .apb_penable_i         (penable),
      .apb_pwrite_i          (pwrite),
      .apb_paddr_i           (paddr),
      .apb_pwdata_i          (pwdata),
      .apb_prdata_o          (prdata),
      .apb_pready_o          (pready),
      .apb_pslverr_o         (pslverr),
      .err_valid_i           (err_valid),
      .err_i                 (err),
      .irq_o                 (irq),
      .ecc_inject_valid_o    (inject_valid),
      .ecc_inject_set_o      (inject_set),
      .ecc_inject_way_o      (inject_way),
      .ecc_inject_mask_o     (inject_mask),
      .ecc_inject_done_i     (inject_done),
      .scrub_enable_o        (scrub_enable),
      .scrub_interval_o      (scrub_interval),
      .scrub_interval_write_o(scrub_interval_write),
      .scrub_set_i           (scrub_set),
      .scrub_passes_i        (scrub_passes),
      .part_weight_o         (part_weight),
      .part_cap_o            (part_cap),
      .agent_part_o          (agent_part),
      .io_part_o             (io_part),
      .stash_cross_o         (stash_cross),
      .done_valid_i          (done_valid),
      .done_partition_i      (done_partition),
      .part_occupancy_i      (occupancy),
      .stash_placed_valid_i  (stash_placed),
      .stash_declined_valid_i(stash_declined),
      .stash_answer_part_i   (stash_answer_part),
      .stash_dropped_valid_i (stash_dropped),
      .stash_dropped_part_i  (stash_dropped_part),
      .bw_ctrl_o             (bw_ctrl),
      .bw_reads_i            (bw_reads),
      .bw_writes_i           (bw_writes),
      .bw_throttled_i        (bw_throttled)
  );

  // CHECKING
  int failures = 0;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      failures++;
      $error("%s", what);
      if (failures >= 50) $fatal(1, "FAIL rb_regs: stopped after %0d failed checks", failures);
    end
  endfunction

  // REGISTER TABLE
  logic [31:0] reg_reset[int];
  logic [31:0] reg_mask[int];  // RW bits
  logic [31:0] shadow[int];  // expected value of the RW registers
  string reg_name[int];

  function automatic void add_reg(logic [11:0] addr, logic [31:0] reset_value, logic [31:0] mask,
                                  string name);
    reg_reset[addr] = reset_value;
    reg_mask[addr]  = mask;
    reg_name[addr]  = name;
  endfunction

  function automatic void build_table();
    logic [31:0] map_mask;
    add_reg(STATUS, {24'h0, slice_id, 4'h0}, '0, "STATUS");
    add_reg(IRQ_ENABLE, IRQ_ENABLE_RESET, PENDING_ALL, "IRQ_ENABLE");
    add_reg(ERR_FIRST, '0, '0, "ERR_FIRST");
    add_reg(ERR_INFO, '0, '0, "ERR_INFO");
    add_reg(ERR_COUNT, '0, '0, "ERR_COUNT");
    add_reg(ECC_INJECT, '0, ECC_INJECT_FIELDS, "ECC_INJECT");
    add_reg(SCRUB_CTRL, '0, 32'h0000_0001, "SCRUB_CTRL");
    add_reg(SCRUB_INTERVAL, SCRUB_INTERVAL_RESET_VALUE, 32'h0000_FFFF, "SCRUB_INTERVAL");
    add_reg(SCRUB_SET, '0, '0, "SCRUB_SET");
    add_reg(SCRUB_PASSES, '0, '0, "SCRUB_PASSES");
    for (int p = 0; p < 8; p++) begin
      add_reg(PART_WEIGHT + 12'(4 * p), 32'd1, 32'h0000_00FF, $sformatf("PART_WEIGHT[%0d]", p));
      add_reg(PART_CAP + 12'(4 * p), 32'(SHARED_POOL), 32'h0000_01FF, $sformatf("PART_CAP[%0d]", p
              ));
    end
    for (int w = 0; w < 8; w++) begin
      map_mask = '0;
      for (int k = 0; k < 8; k++) if (8 * w + k < AGENTS) map_mask[4*k+:3] = 3'h7;
      add_reg(AGENT_MAP + 12'(4 * w), '0, map_mask, $sformatf("AGENT_MAP[%0d]", w));
    end
    add_reg(IO_MAP, '0, 32'h0000_7777, "IO_MAP");
    add_reg(STASH_CROSS, '0, 32'h0000_00FF, "STASH_CROSS");
    for (int p = 0; p < 8; p++) begin
      for (int j = 0; j < 4; j++) begin
        add_reg(COUNTERS + 12'(16 * p + 4 * j), '0, '0, $sformatf("COUNTERS[%0d]+0x%0h", p, 4 * j));
      end
    end
    for (int p = 0; p < 8; p++) begin
      add_reg(STASH_PLACED + 12'(4 * p), '0, '0, $sformatf("STASH_PLACED[%0d]", p));
      add_reg(STASH_DECLINED + 12'(4 * p), '0, '0, $sformatf("STASH_DECLINED[%0d]", p));
      add_reg(STASH_DROPPED + 12'(4 * p), '0, '0, $sformatf("STASH_DROPPED[%0d]", p));
    end
    for (int p = 0; p < 8; p++) begin
      add_reg(BW_CTRL + 12'(4 * p), BW_CTRL_RESET, BW_CTRL_FIELDS, $sformatf("BW_CTRL[%0d]", p));
      add_reg(BW_READS + 12'(4 * p), '0, '0, $sformatf("BW_READS[%0d]", p));
      add_reg(BW_WRITES + 12'(4 * p), '0, '0, $sformatf("BW_WRITES[%0d]", p));
      add_reg(BW_THROTTLED + 12'(4 * p), '0, '0, $sformatf("BW_THROTTLED[%0d]", p));
    end
  endfunction

  // The regulator counters are inputs, and their registers read them as they are.
  function automatic logic [31:0] live_value(int addr, logic [31:0] otherwise);
    int p = (addr % 32) / 4;
    if (addr >= BW_READS && addr < BW_READS + 32) return bw_reads[p];
    if (addr >= BW_WRITES && addr < BW_WRITES + 32) return bw_writes[p];
    if (addr >= BW_THROTTLED && addr < BW_THROTTLED + 32) return bw_throttled[p];
    return otherwise;
  endfunction

  function automatic void reset_shadow();
    foreach (reg_reset[a]) shadow[a] = reg_reset[a];
  endfunction

  function automatic bit is_mapped(int addr);
    return reg_reset.exists(addr);
  endfunction

  // PARTITION OUTPUTS
  localparam int SETUP_W = $bits(part_weight) + $bits(part_cap) + $bits(agent_part)
      + $bits(io_part) + $bits(stash_cross) + $bits(bw_ctrl);
  typedef logic [SETUP_W-1:0] setup_t;

  function automatic setup_t setup_seen();
    return {part_weight, part_cap, agent_part, io_part, stash_cross, bw_ctrl};
  endfunction

  function automatic setup_t setup_expected();
    logic [PARTITIONS-1:0][7:0] weight;
    logic [PARTITIONS-1:0][8:0] cap;
    logic [AGENTS-1:0][PART_W-1:0] agent;
    logic [IO_PORTS-1:0][PART_W-1:0] port;
    rb_bw_ctrl_t [PARTITIONS-1:0] bw;
    for (int p = 0; p < PARTITIONS; p++) begin
      weight[p] = shadow[PART_WEIGHT+4*p][7:0];
      cap[p] = shadow[PART_CAP+4*p][8:0];
      bw[p].enable = shadow[BW_CTRL+4*p][0];
      bw[p].rate = shadow[BW_CTRL+4*p][13:4];
      bw[p].burst = shadow[BW_CTRL+4*p][25:16];
    end
    for (int a = 0; a < AGENTS; a++) agent[a] = shadow[AGENT_MAP+4*(a/8)][4*(a%8)+:PART_W];
    for (int i = 0; i < IO_PORTS; i++) port[i] = shadow[IO_MAP][4*i+:PART_W];
    return {weight, cap, agent, port, shadow[STASH_CROSS][PARTITIONS-1:0], bw};
  endfunction

  // APB MASTER
  // A transfer starts at a falling edge and returns at the falling edge after
  // its access phase, with the bus idle unless the next transfer follows at once.
  setup_t setup_at_access;
  logic   irq_at_access;
  logic   inject_valid_at_access;
  int     setup_cycle;  // rising edges before the setup phase
  int     rising_edges = 0;

  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                              output logic [31:0] rdata, output logic error);
    int waits = 0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : $urandom();
    setup_cycle = rising_edges;
    @(negedge clk);
    penable = 1'b1;
    #SAMPLE_DELAY;
    while (!pready && waits < 4) begin
      waits++;
      @(negedge clk);
      #SAMPLE_DELAY;
    end
    check(waits == 0, $sformatf("%0d wait states on access to 0x%03h", waits, addr));
    rdata = prdata;
    error = pslverr;
    setup_at_access = setup_seen();
    irq_at_access = irq;
    inject_valid_at_access = inject_valid;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic error;
    apb_transfer(1'b0, addr, '0, data, error);
    check(!error, $sformatf("PSLVERR on read of 0x%03h", addr));
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    reg_read(addr, data);
    check(data == expected, $sformatf(
          "%s: 0x%03h read 0x%08h, expected 0x%08h", what, addr, data, expected));
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic error;
    apb_transfer(1'b1, addr, data, rdata, error);
    check(!error, $sformatf("PSLVERR on write of 0x%03h", addr));
    if (reg_mask.exists(addr))
      shadow[addr] = (shadow[addr] & ~reg_mask[addr]) | (data & reg_mask[addr]);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // SCRUBBER OUTPUTS
  // A write of INTERVAL pulses scrub_interval_write in the cycle after its
  // access phase, the cycle in which the new value is out.
  bit interval_access_q = 1'b0;
  int interval_writes = 0;
  int interval_pulses = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_access_q <= 1'b0;
    end else begin
      automatic bit access = psel && penable && pready && pwrite && paddr == SCRUB_INTERVAL;
      check(scrub_interval_write === interval_access_q, $sformatf(
            "scrub_interval_write %0b, expected %0b", scrub_interval_write, interval_access_q));
      if (scrub_interval_write) interval_pulses++;
      if (access) interval_writes++;
      interval_access_q <= access;
    end
  end

  function automatic bit scrub_outputs_ok();
    return scrub_enable === shadow[SCRUB_CTRL][0] && scrub_interval === shadow[SCRUB_INTERVAL][15:0];
  endfunction

  // ERROR SOURCES
  function automatic rb_err_t make_err(int code, logic [27:0] info);
    rb_err_t e;
    e.code = rb_err_e'(code);
    e.info = info;
    return e;
  endfunction

  // Drives one cycle of errors from the falling edge this is called at.
  task automatic pulse_errors(input logic [ERR_SOURCES-1:0] valid,
                              input rb_err_t values[ERR_SOURCES]);
    for (int s = 0; s < ERR_SOURCES; s++) err[s] = values[s];
    err_valid = valid;
    @(negedge clk);
    err_valid = '0;
    err = '0;
  endtask

  task automatic pulse_one_error(input int source, input int code, input logic [27:0] info);
    rb_err_t values[ERR_SOURCES];
    foreach (values[s]) values[s] = '0;
    values[source] = make_err(code, info);
    pulse_errors(ERR_SOURCES'(1) << source, values);
  endtask

  task automatic empty_log();
    reg_write(ERR_COUNT, CLEAR | PENDING_ALL);
    expect_read(ERR_COUNT, '0, "log after CLEAR and W1C of every pending bit");
  endtask

  // COUNTER MODEL
  // The model adds the inputs at every rising edge out of reset. history
  // keeps the model after each edge while a phase checks reads in flight.
  bit traffic_random = 1'b0;
  bit keep_history = 1'b0;
  longint unsigned counter_model[STAT_COUNTERS];
  longint unsigned history[int][STAT_COUNTERS];

  always @(posedge clk) begin
    rising_edges++;
    if (rst_n) begin
      for (int p = 0; p < PARTITIONS; p++) begin
        if (done_valid && done_partition == PART_W'(p)) counter_model[2*p]++;
        counter_model[2*p+1] += longint'(occupancy[p]);
      end
      if (keep_history) history[rising_edges] = counter_model;
    end
  end

  always @(negedge rst_n) begin
    foreach (counter_model[c]) counter_model[c] = 0;
  end

  always @(negedge clk) begin
    if (traffic_random && rst_n) begin
      automatic int left = REQ_ENTRIES;
      done_valid = ($urandom_range(9) < 6);
      done_partition = PART_W'($urandom());
      for (int p = 0; p < PARTITIONS; p++) begin
        automatic int amount = $urandom_range(REQ_ENTRIES / PARTITIONS + 8);
        if (amount > left) amount = left;
        occupancy[p] = OCCUPANCY_W'(amount);
        left -= amount;
      end
    end
  end

  function automatic logic [11:0] counter_addr(int counter, bit high);
    return COUNTERS + 12'(16 * (counter / 2) + 8 * (counter % 2) + 4 * high);
  endfunction

  task automatic read_counter(input int counter, output longint unsigned value, output int cycle);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(counter_addr(counter, 1'b0), low);
    cycle = setup_cycle;
    reg_read(counter_addr(counter, 1'b1), high);
    check(high[31:16] == '0, $sformatf(
          "counter %0d high word 0x%08h has bits above 15", counter, high));
    value = {16'h0, high[15:0], low};
  endtask

  task automatic expect_counters_exact(input string what);
    longint unsigned value;
    int cycle;
    for (int c = 0; c < STAT_COUNTERS; c++) begin
      read_counter(c, value, cycle);
      check(value == (counter_model[c] & 64'hFFFF_FFFF_FFFF), $sformatf(
            "%s: counter %0d read 0x%012h, expected 0x%012h", what, c, value, counter_model[c]));
    end
  endtask

  // STASH COUNTER MODEL
  // Counter k * PARTITIONS + p is kind k of partition p. Both drop sources
  // may name one partition in a cycle, which counts two.
  bit stash_random = 1'b0;
  bit [31:0] stash_model[STASH_COUNTERS];
  bit [31:0] stash_history[int][STASH_COUNTERS];
  int stash_double_drops = 0;  // cycles with both drops in one partition
  logic [STASH_COUNTERS-1:0][31:0] stash_preset;  // forced into the counters by the wrap test

  always @(posedge clk) begin
    if (rst_n) begin
      if (stash_placed) stash_model[0*PARTITIONS+int'(stash_answer_part)]++;
      if (stash_declined) stash_model[1*PARTITIONS+int'(stash_answer_part)]++;
      for (int d = 0; d < 2; d++) begin
        if (stash_dropped[d]) stash_model[2*PARTITIONS+int'(stash_dropped_part[d])]++;
      end
      if (stash_dropped == 2'b11 && stash_dropped_part[0] == stash_dropped_part[1]) begin
        stash_double_drops++;
      end
      if (keep_history) stash_history[rising_edges] = stash_model;
    end
  end

  always @(negedge rst_n) begin
    foreach (stash_model[c]) stash_model[c] = 0;
  end

  // One offer answer at most per cycle, placed or declined.
  always @(negedge clk) begin
    if (stash_random && rst_n) begin
      automatic int answer = $urandom_range(2);
      stash_placed = (answer == 1);
      stash_declined = (answer == 2);
      stash_answer_part = PART_W'($urandom());
      stash_dropped = 2'($urandom());
      stash_dropped_part[0] = PART_W'($urandom());
      stash_dropped_part[1] = ($urandom_range(2) == 0) ? stash_dropped_part[0] :
          PART_W'($urandom());
    end
  end

  function automatic void stash_events_idle();
    stash_placed   = 1'b0;
    stash_declined = 1'b0;
    stash_dropped  = '0;
  endfunction

  function automatic logic [11:0] stash_addr(int counter);
    return STASH_PLACED + 12'(4 * counter);
  endfunction

  task automatic expect_stash_exact(input string what);
    for (int c = 0; c < STASH_COUNTERS; c++) begin
      expect_read(stash_addr(c), stash_model[c], $sformatf("%s: stash counter %0d", what, c));
    end
  endtask

  // Drives one cycle of stash events from the falling edge this is called at.
  task automatic pulse_stash(input bit placed, input bit declined, input int answer_part,
                             input logic [1:0] dropped, input int drop_part0, input int drop_part1);
    stash_placed = placed;
    stash_declined = declined;
    stash_answer_part = PART_W'(answer_part);
    stash_dropped = dropped;
    stash_dropped_part[0] = PART_W'(drop_part0);
    stash_dropped_part[1] = PART_W'(drop_part1);
    @(negedge clk);
    stash_events_idle();
  endtask

  // RESET CHECKS
  task automatic check_in_reset(input string what);
    check(pready === 1'b0, {what, ": PREADY is not 0 in reset"});
    check(irq === 1'b0, {what, ": irq_o is not 0 in reset"});
    check(inject_valid === 1'b0, {what, ": injection armed in reset"});
    reset_shadow();
    check(setup_seen() === setup_expected(), {what, ": partition outputs not at reset values"});
    check(scrub_enable === 1'b0 && scrub_interval === 16'd256 && scrub_interval_write === 1'b0,
          {what, ": scrubber outputs not at reset values"});
  endtask

  task automatic expect_all_registers(input string what);
    foreach (reg_reset[a]) begin
      logic [31:0] expected;
      expected = reg_mask[a] != 0 ? shadow[a] : reg_reset[a];
      if (a == STATUS) expected = {24'h0, slice_id, 2'b0, irq, sweep_done};
      if (a == SCRUB_SET) expected = 32'(scrub_set);
      if (a == SCRUB_PASSES) expected = scrub_passes;
      expected = live_value(a, expected);
      expect_read(12'(a), expected, {what, " ", reg_name[a]});
    end
  endtask

  // TESTS
  int irq_latency;

  task automatic test_first_access_and_reset_values();
    check_in_reset("power-on reset");

    // release between edges, then a setup phase in the first cycle after
    @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);
    expect_read(STATUS, {24'h0, slice_id, 4'h0}, "first access after reset");
    expect_all_registers("reset value");
    check(setup_seen() === setup_expected(), "partition outputs differ from reset values");
    check(inject_valid === 1'b0 && irq === 1'b0, "injection or irq active after reset");

    sweep_done = 1'b1;
    idle(1);
    expect_read(STATUS, {24'h0, slice_id, 4'h1}, "STATUS with the sweep done");
  endtask

  task automatic test_decode();
    logic [31:0] data;
    logic error;
    int unmapped = 0;
    for (int a = 0; a < 4096; a++) begin
      apb_transfer(1'b0, 12'(a), '0, data, error);
      if (is_mapped(a)) begin
        logic [31:0] expected;
        expected = reg_mask[a] != 0 ? shadow[a] : reg_reset[a];
        if (a == STATUS) expected = {24'h0, slice_id, 2'b0, irq, sweep_done};
        if (a == SCRUB_SET) expected = 32'(scrub_set);
        if (a == SCRUB_PASSES) expected = scrub_passes;
        expected = live_value(a, expected);
        check(!error && data == expected, $sformatf(
              "read of 0x%03h: PSLVERR %0b data 0x%08h, expected 0x%08h", a, error, data, expected
              ));
      end else begin
        unmapped++;
        check(error && data == '0, $sformatf(
              "unmapped or misaligned read of 0x%03h: PSLVERR %0b data 0x%08h", a, error, data));
      end
    end
    for (int a = 0; a < 4096; a++) begin
      if (!is_mapped(a)) begin
        apb_transfer(1'b1, 12'(a), '1, data, error);
        check(error, $sformatf("unmapped or misaligned write of 0x%03h without PSLVERR", a));
      end
    end
    check(unmapped == 4096 - MAPPED_WORDS, $sformatf(
          "%0d unmapped addresses, expected %0d", unmapped, 4096 - MAPPED_WORDS));
    expect_all_registers("after writes to unmapped addresses");
    check(setup_seen() === setup_expected(), "unmapped writes changed a partition output");
    check(inject_valid === 1'b0, "unmapped writes armed the injection");
  endtask

  task automatic test_access_types();
    foreach (reg_reset[a]) begin
      logic [31:0] expected;
      reg_write(12'(a), '1);
      expected = (reg_reset[a] & ~reg_mask[a]) | reg_mask[a];
      if (a == STATUS) expected = {24'h0, slice_id, 2'b0, irq, sweep_done};
      expected = live_value(a, expected);
      expect_read(12'(a), expected, {"all ones written to ", reg_name[a]});
      check(setup_seen() === setup_expected(), {"outputs after all ones to ", reg_name[a]});
      check(scrub_outputs_ok(), {"scrubber outputs after all ones to ", reg_name[a]});
      if (a == ECC_INJECT) begin
        check(inject_valid && inject_set == '1 && inject_way == '1 && inject_mask == '0,
              "injection outputs after all ones (BIT 127 flips nothing)");
      end
      reg_write(12'(a), '0);
      expected = reg_reset[a] & ~reg_mask[a];
      if (a == STATUS) expected = {24'h0, slice_id, 2'b0, irq, sweep_done};
      expected = live_value(a, expected);
      expect_read(12'(a), expected, {"zero written to ", reg_name[a]});
      check(setup_seen() === setup_expected(), {"outputs after zero to ", reg_name[a]});
      check(scrub_outputs_ok(), {"scrubber outputs after zero to ", reg_name[a]});
      reg_write(12'(a), reg_reset[a]);
    end
    expect_all_registers("after access type pass");
  endtask

  task automatic test_partition_setup();
    logic [11:0] addr;
    logic [31:0] data;
    setup_t outputs_before;
    for (int n = 0; n < 300; n++) begin
      case ($urandom_range(
          5
      ))
        4: addr = BW_CTRL + 12'(4 * $urandom_range(7));
        0: addr = PART_WEIGHT + 12'(4 * $urandom_range(7));
        1: addr = PART_CAP + 12'(4 * $urandom_range(7));
        2: addr = AGENT_MAP + 12'(4 * $urandom_range(7));
        3: addr = STASH_CROSS;
        default: addr = IO_MAP;
      endcase
      data = $urandom();
      outputs_before = setup_expected();
      reg_write(addr, data);
      check(setup_at_access === outputs_before, $sformatf(
            "write of 0x%03h changed outputs in its access phase", addr));
      check(setup_seen() === setup_expected(), $sformatf(
            "write of 0x%03h not on the outputs in the cycle after its access phase", addr));
      if ($urandom_range(3) == 0) expect_read(addr, shadow[addr], "partition register read back");
    end
    expect_all_registers("after partition writes");
  endtask

  task automatic measure_irq_latency();
    irq_latency = 0;
    pulse_one_error(3, ERR_ECC_FATAL, 28'h0AB_CDEF);
    irq_latency = 1;
    while (!irq && irq_latency <= MAX_LATENCY) begin
      @(negedge clk);
      irq_latency++;
    end
    check(irq, "ERR_ECC_FATAL did not raise irq_o");
    $display("error to irq_o: %0d cycles", irq_latency);
    expect_read(ERR_FIRST, 32'h20AB_CDEF, "first error");
    expect_read(ERR_INFO, 32'h20AB_CDEF, "latest error");
    expect_read(ERR_COUNT, 32'h0001_0004, "count and pending after one error");
    expect_read(STATUS, {24'h0, slice_id, 4'h3}, "STATUS.IRQ");
  endtask

  task automatic test_irq_and_w1c();
    // W1C drops irq in the cycle after the access phase; COUNT and other bits stay
    reg_write(ERR_COUNT, 32'h0000_0004 | 32'h0FFF_0000);
    check(irq_at_access && !irq, "W1C of PENDING[2] did not drop irq_o in the next cycle");
    expect_read(ERR_COUNT, 32'h0001_0000, "after W1C of PENDING[2]");

    // a disabled code pends without an interrupt
    pulse_one_error(0, ERR_ECC_CORRECTED, 28'h000_0105);
    repeat (irq_latency + 2) begin
      check(!irq, "irq_o raised by a disabled code");
      @(negedge clk);
    end
    expect_read(ERR_COUNT, 32'h0002_0002, "after a corrected error");
    expect_read(ERR_FIRST, 32'h20AB_CDEF, "first error kept");
    expect_read(ERR_INFO, 32'h1000_0105, "latest error");

    reg_write(IRQ_ENABLE, IRQ_ENABLE_RESET | 32'h2);
    check(!irq_at_access && irq, "enabling a pending code did not raise irq_o in the next cycle");
    reg_write(IRQ_ENABLE, IRQ_ENABLE_RESET);
    check(irq_at_access && !irq, "disabling the pending code did not drop irq_o");
    reg_write(IRQ_ENABLE, 32'hFFFF_FFFF);
    check(irq, "irq_o low with every code enabled");
    expect_read(IRQ_ENABLE, PENDING_ALL, "IRQ_ENABLE reserved bits");
    reg_write(ERR_COUNT, 32'h0000_0002);
    check(!irq, "irq_o high with nothing pending");
    reg_write(IRQ_ENABLE, IRQ_ENABLE_RESET);

    // CLEAR empties the log and keeps PENDING
    pulse_one_error(5, ERR_CREDIT, 28'h000_0011);
    idle(MAX_LATENCY);
    reg_write(ERR_COUNT, CLEAR);
    expect_read(ERR_FIRST, '0, "ERR_FIRST after CLEAR");
    expect_read(ERR_INFO, '0, "ERR_INFO after CLEAR");
    expect_read(ERR_COUNT, 32'h0000_0020, "CLEAR keeps PENDING, reads 0 itself");
    empty_log();
  endtask

  task automatic test_simultaneous_errors();
    rb_err_t values[ERR_SOURCES];
    logic [31:0] first;
    int codes[ERR_SOURCES] = '{7, 3, 9, 5, 3, 10, 6, 8};
    for (int s = 0; s < ERR_SOURCES; s++) values[s] = make_err(codes[s], 28'(16'hE000 + s));
    pulse_errors('1, values);
    idle(MAX_LATENCY);
    check(!irq, "irq_o raised by codes that are disabled at reset");
    expect_read(ERR_COUNT, 32'h0008_07E8, "eight errors in one cycle");
    reg_read(ERR_FIRST, first);
    check(first == 32'h3000_E001 || first == 32'h3000_E004, $sformatf(
          "ERR_FIRST 0x%08h is not the lowest code of the cycle", first));
    expect_read(ERR_INFO, first, "ERR_INFO of the same cycle");

    // idle sources carry low codes that must not be logged
    foreach (values[s]) values[s] = make_err(1, 28'(16'hD000 + s));
    values[2] = make_err(ERR_MEM_WRITE, 28'h0000_0042);
    values[6] = make_err(ERR_ECC_CORRECTED, 28'h000_2107);
    values[0] = make_err(ERR_ECC_CORRECTED, 28'hFFF_FFFF);
    pulse_errors(8'b0100_0100, values);
    idle(MAX_LATENCY);
    check(irq, "ERR_MEM_WRITE did not raise irq_o");
    expect_read(ERR_COUNT, 32'h000A_07FA, "two more errors");
    expect_read(ERR_FIRST, first, "ERR_FIRST kept");
    expect_read(ERR_INFO, 32'h1000_2107, "latest is the lowest code");
    empty_log();
  endtask

  // A failed write and a failed read in one cycle on an empty log, the read on
  // the higher source and then on the lower one.
  task automatic test_memory_error_pair();
    rb_err_t values[ERR_SOURCES];
    for (int order = 0; order < 2; order++) begin
      int write_source = order == 0 ? 3 : ERR_SOURCES - 1;
      int read_source = order == 0 ? ERR_SOURCES - 1 : 3;
      empty_log();
      foreach (values[s]) values[s] = '0;
      values[write_source] = make_err(ERR_MEM_WRITE, 28'h000_0014);
      values[read_source]  = make_err(ERR_MEM_READ, 28'h000_0015);
      pulse_errors((ERR_SOURCES'(1) << write_source) | (ERR_SOURCES'(1) << read_source), values);
      idle(MAX_LATENCY);
      check(irq, "ERR_MEM_WRITE with ERR_MEM_READ did not raise irq_o");
      expect_read(ERR_COUNT, 32'h0002_0018, "read and write errors in one cycle");
      expect_read(ERR_FIRST, 32'h3000_0015, "ERR_FIRST takes the read error");
      expect_read(ERR_INFO, 32'h3000_0015, "ERR_INFO takes the read error");
    end
    empty_log();
  endtask

  // Clears the log (or PENDING[4]) so that its write takes effect at the edge
  // where an ERR_MEM_WRITE is logged, shifted by offset cycles.
  task automatic clear_race(input bit use_clear, input int offset);
    int lead = irq_latency + 2;
    fork
      begin
        idle(lead);
        reg_write(ERR_COUNT, use_clear ? CLEAR : 32'h0000_0010);
      end
      begin
        idle(lead + 2 - irq_latency + offset);
        pulse_one_error(4, ERR_MEM_WRITE, 28'h000_0077);
      end
    join
    idle(MAX_LATENCY);
  endtask

  task automatic test_clear_races();
    // CLEAR: logged one cycle early is cleared, in the cycle of the clear or later is kept
    for (int offset = -1; offset <= 1; offset++) begin
      empty_log();
      clear_race(1'b1, offset);
      if (offset < 0) begin
        expect_read(ERR_COUNT, 32'h0000_0010, "error logged the cycle before CLEAR");
        expect_read(ERR_FIRST, '0, "ERR_FIRST cleared");
        expect_read(ERR_INFO, '0, "ERR_INFO cleared");
      end else begin
        expect_read(ERR_COUNT, 32'h0001_0010, $sformatf(
                    "error logged %0d cycles after CLEAR", offset));
        expect_read(ERR_FIRST, 32'h4000_0077, "ERR_FIRST kept through CLEAR");
        expect_read(ERR_INFO, 32'h4000_0077, "ERR_INFO kept through CLEAR");
      end
    end

    // W1C of PENDING[4] racing a new ERR_MEM_WRITE
    for (int offset = -1; offset <= 1; offset++) begin
      empty_log();
      pulse_one_error(1, ERR_MEM_WRITE, 28'h000_0076);
      idle(MAX_LATENCY);
      clear_race(1'b0, offset);
      check(irq == (offset >= 0), $sformatf(
            "irq_o %0b after W1C racing an error at offset %0d", irq, offset));
      expect_read(ERR_COUNT, {4'h0, 12'd2, 16'(offset >= 0 ? 16'h0010 : 16'h0000)}, $sformatf(
                  "PENDING[4] after W1C racing an error at offset %0d", offset));
    end
    empty_log();
  endtask

  task automatic test_random_errors(input int cycles, input int percent, input string what);
    rb_err_t values[ERR_SOURCES];
    logic [ERR_SOURCES-1:0] valid;
    logic [CODE_HIGH:1] pending = '0;
    int count = 0;
    int first_code = 0;
    int latest_code = 0;
    logic [27:0] first_infos[$];
    logic [27:0] latest_infos[$];
    logic [31:0] data;
    for (int n = 0; n < cycles; n++) begin
      int low = 16;
      logic [27:0] infos[$];
      for (int s = 0; s < ERR_SOURCES; s++) begin
        valid[s]  = $urandom_range(99) < percent;
        values[s] = make_err($urandom_range(CODE_HIGH, 1), 28'($urandom()));
        if (valid[s] && values[s].code < low) low = values[s].code;
      end
      foreach (values[s]) if (valid[s] && values[s].code == low) infos.push_back(values[s].info);
      if (valid != '0) begin
        foreach (values[s]) if (valid[s]) pending[values[s].code] = 1'b1;
        if (count == 0) begin
          first_code  = low;
          first_infos = infos;
        end
        count += $countones(valid);
        latest_code  = low;
        latest_infos = infos;
      end
      for (int s = 0; s < ERR_SOURCES; s++) err[s] = values[s];
      err_valid = valid;
      @(negedge clk);
    end
    err_valid = '0;
    idle(MAX_LATENCY);
    if (count > 4095) count = 4095;
    expect_read(ERR_COUNT, {4'h0, 12'(count), 4'h0, pending, 1'b0}, {what, " ERR_COUNT"});
    check(irq == |(pending & IRQ_ENABLE_RESET[CODE_HIGH:1]), {what, ": irq_o differs from PENDING"
          });
    reg_read(ERR_FIRST, data);
    check(data[31:28] == 4'(first_code) && data[27:0] inside {first_infos}, $sformatf(
          "%s: ERR_FIRST 0x%08h, expected code %0d", what, data, first_code));
    reg_read(ERR_INFO, data);
    check(data[31:28] == 4'(latest_code) && data[27:0] inside {latest_infos}, $sformatf(
          "%s: ERR_INFO 0x%08h, expected code %0d", what, data, latest_code));
    empty_log();
  endtask

  function automatic logic [FCODE_W-1:0] spec_mask(int bit_index, bit double_flip);
    logic [FCODE_W-1:0] mask = '0;
    if (bit_index < FCODE_W) mask[bit_index] = 1'b1;
    if (double_flip && bit_index + 1 < FCODE_W) mask[bit_index+1] = 1'b1;
    return mask;
  endfunction

  task automatic test_ecc_injection();
    int bits[6] = '{0, 5, FCODE_W - 2, FCODE_W - 1, FCODE_W, 127};
    for (int n = 0; n < 12; n++) begin
      int bit_index = bits[n/2];
      bit double_flip = n % 2;
      logic [3:0] way = 4'($urandom());
      logic [10:0] set = 11'($urandom());
      logic [31:0] value = {5'h0, set, 1'b0, 7'(bit_index), way, 2'b0, double_flip, 1'b1};
      reg_write(ECC_INJECT, value);
      check(!inject_valid_at_access && inject_valid,
            "ARM not on the port in the cycle after the write");
      check(inject_set == set[SET_W-1:0] && inject_way == way[WAY_W-1:0], $sformatf(
            "injection set %0h way %0h, written %0h and %0h", inject_set, inject_way, set, way));
      check(inject_mask == spec_mask(bit_index, double_flip), $sformatf(
            "injection mask for BIT %0d DOUBLE %0b: %h", bit_index, double_flip, inject_mask));
      expect_read(ECC_INJECT, value, "ECC_INJECT while armed");
      idle($urandom_range(3));
      inject_done = 1'b1;
      @(negedge clk);
      inject_done = 1'b0;
      check(!inject_valid, "ARM did not clear itself when the injection was done");
      expect_read(ECC_INJECT, value & ~32'h1, "ECC_INJECT after the injection");
    end

    // a new arming in the cycle the previous one completes is kept
    reg_write(ECC_INJECT, 32'h0000_0301);
    fork
      reg_write(ECC_INJECT, 32'h0123_0451);
      begin
        @(negedge clk);
        inject_done = 1'b1;
        @(negedge clk);
        inject_done = 1'b0;
      end
    join
    check(inject_valid && inject_way == WAY_W'(5) && inject_mask == spec_mask(4, 1'b0),
          "a write in the cycle of the done pulse was lost");
    expect_read(ECC_INJECT, 32'h0123_0451, "ECC_INJECT written in the cycle of done");
    reg_write(ECC_INJECT, '0);
    check(!inject_valid, "writing ARM 0 did not disarm");
  endtask

  task automatic test_counters_under_traffic();
    longint unsigned value;
    int cycle;
    keep_history   = 1'b1;
    traffic_random = 1'b1;
    idle(MAX_LATENCY + 2);
    for (int n = 0; n < 400; n++) begin
      int counter = $urandom_range(STAT_COUNTERS - 1);
      read_counter(counter, value, cycle);
      check(value >= history[cycle-MAX_LATENCY][counter] && value <= history[cycle+1][counter],
            $sformatf(
            "counter %0d read 0x%012h outside [0x%012h, 0x%012h]",
            counter,
            value,
            history[cycle-MAX_LATENCY][counter],
            history[cycle+1][counter]
            ));
    end
    traffic_random = 1'b0;
    done_valid = 1'b0;
    occupancy = '0;
    keep_history = 1'b0;
    history.delete();
    idle(MAX_LATENCY);
    expect_counters_exact("after random traffic");
  endtask

  function automatic longint unsigned step_to(longint unsigned target, longint unsigned value);
    return value >= target ? 0 : (target - value > 128 ? 128 : target - value);
  endfunction

  // Brings the wait counters of two partitions to 2^32 - 1, then crosses into
  // the high half: one at the first read that can see the crossing, to catch
  // a high half that lags the low word, and one to show that the high word
  // returns the snapshot of the last low-word read.
  task automatic test_counter_wrap();
    localparam int EDGE = 5;
    localparam int SNAP = 6;
    longint unsigned value;
    int cycle;
    int lag;
    logic [31:0] data;

    // cycles from an occupancy pulse to the first low-word read that sees it
    lag = -1;
    for (int k = 0; k <= MAX_LATENCY && lag < 0; k++) begin
      idle(MAX_LATENCY);
      reg_read(counter_addr(2 * EDGE + 1, 1'b0), data);
      fork
        begin
          idle(MAX_LATENCY);
          reg_read(counter_addr(2 * EDGE + 1, 1'b0), data);
        end
        begin
          idle(MAX_LATENCY - k);
          occupancy[EDGE] = 1;
          @(negedge clk);
          occupancy[EDGE] = 0;
        end
      join
      if (data == 32'(counter_model[2*EDGE+1])) lag = k;
    end
    check(lag >= 0, "an occupancy pulse never reached the WAIT counter");
    $display("occupancy to WAIT read: %0d cycles", lag);
    idle(MAX_LATENCY);

    // both wait counters to 2^32 - 1 at up to 128 entries a cycle each
    while (counter_model[2*EDGE+1] < LOW_WRAP - 1 || counter_model[2*SNAP+1] < LOW_WRAP - 1) begin
      occupancy[EDGE] = OCCUPANCY_W'(step_to(LOW_WRAP - 1, counter_model[2*EDGE+1]));
      occupancy[SNAP] = OCCUPANCY_W'(step_to(LOW_WRAP - 1, counter_model[2*SNAP+1]));
      @(negedge clk);
    end
    occupancy = '0;
    idle(MAX_LATENCY);
    read_counter(2 * EDGE + 1, value, cycle);
    check(value == LOW_WRAP - 1, $sformatf(
          "WAIT of partition %0d read 0x%012h before the wrap", EDGE, value));
    read_counter(2 * SNAP + 1, value, cycle);
    check(value == LOW_WRAP - 1, $sformatf(
          "WAIT of partition %0d read 0x%012h before the wrap", SNAP, value));

    // crossing seen by the first read that can see it
    if (lag >= 0) begin
      fork
        begin
          idle(lag);
          reg_read(counter_addr(2 * EDGE + 1, 1'b0), data);
        end
        begin
          occupancy[EDGE] = 1;
          @(negedge clk);
          occupancy[EDGE] = 0;
        end
      join
      expect_read(counter_addr(2 * EDGE + 1, 1'b1), 32'h1,
                  "high half captured by the first read after the low word wrapped");
      check(data == 32'h0, $sformatf("low word 0x%08h at the first read after the wrap", data));
    end

    // high word keeps the snapshot while the live count has moved on
    occupancy[SNAP] = 1;
    @(negedge clk);
    occupancy[SNAP] = 0;
    idle(MAX_LATENCY);
    expect_read(counter_addr(2 * SNAP + 1, 1'b1), 32'h0,
                "high word is the snapshot, not the count");
    expect_read(counter_addr(2 * SNAP + 1, 1'b0), 32'h0, "low word after the wrap");
    expect_read(counter_addr(2 * SNAP + 1, 1'b1), 32'h1, "high word after a new snapshot");
    expect_counters_exact("after the wrap");
  endtask

  // Every counter gets a count of its own, so a partition or kind that lands in
  // the wrong counter shows. Placed p + 1, declined p + 9, and dropped p + 17
  // (p + 14 from the decision and 3 from failed memory reads).
  task automatic test_stash_per_partition();
    logic [31:0] start[STASH_COUNTERS];
    logic [31:0] data;
    logic        error;

    idle(MAX_LATENCY);
    foreach (start[c]) start[c] = stash_model[c];
    for (int p = 0; p < PARTITIONS; p++) begin
      for (int n = 0; n < p + 1; n++) pulse_stash(1'b1, 1'b0, p, 2'b00, 0, 0);
      for (int n = 0; n < p + 9; n++) pulse_stash(1'b0, 1'b1, p, 2'b00, 0, 0);
      for (int n = 0; n < p + 14; n++) pulse_stash(1'b0, 1'b0, 0, 2'b01, p, 0);
      for (int n = 0; n < 3; n++) pulse_stash(1'b0, 1'b0, 0, 2'b10, 0, p);
    end
    idle(MAX_LATENCY);
    for (int p = 0; p < PARTITIONS; p++) begin
      expect_read(stash_addr(0 * PARTITIONS + p), start[0*PARTITIONS+p] + 32'(p + 1),
                  $sformatf("STASH_PLACED[%0d] after %0d accepts", p, p + 1));
      expect_read(stash_addr(1 * PARTITIONS + p), start[1*PARTITIONS+p] + 32'(p + 9),
                  $sformatf("STASH_DECLINED[%0d] after %0d declines", p, p + 9));
      expect_read(stash_addr(2 * PARTITIONS + p), start[2*PARTITIONS+p] + 32'(p + 17),
                  $sformatf("STASH_DROPPED[%0d] after %0d drops from two sources", p, p + 17));
    end

    // writes are ignored without error, and the log clear and the completion
    // counter reads leave the stash counters alone
    for (int c = 0; c < STASH_COUNTERS; c++) begin
      apb_transfer(1'b1, stash_addr(c), '1, data, error);
      check(!error, $sformatf("PSLVERR on a write to stash counter %0d", c));
      apb_transfer(1'b1, stash_addr(c), '0, data, error);
      check(!error, $sformatf("PSLVERR on a write to stash counter %0d", c));
    end
    reg_write(ERR_COUNT, CLEAR);
    for (int p = 0; p < PARTITIONS; p++) reg_read(COUNTERS + 12'(16 * p), data);
    expect_stash_exact("after writes, a log clear and counter reads");
    expect_read(STASH_CROSS, shadow[STASH_CROSS], "STASH_CROSS after the counter events");
  endtask

  // The STASH_CROSS output and the three counters of each partition, counted
  // against fixed values first, then against the model under random events.
  task automatic test_stash_counters();
    logic [31:0] data;
    logic [31:0] expected[STASH_COUNTERS];
    int cycle;

    reg_write(STASH_CROSS, 32'hFFFF_FF5A);
    check(stash_cross == 8'h5A, $sformatf("stash_cross_o %02h after writing 0x5A", stash_cross));
    expect_read(STASH_CROSS, 32'h0000_005A, "STASH_CROSS reserved bits");

    // one event of each kind, then two drops in one cycle for one partition
    foreach (expected[c]) expected[c] = 0;
    pulse_stash(1'b1, 1'b0, 3, 2'b00, 0, 0);
    pulse_stash(1'b0, 1'b1, 7, 2'b01, 4, 1);
    pulse_stash(1'b0, 1'b0, 0, 2'b10, 6, 2);
    pulse_stash(1'b0, 1'b0, 0, 2'b11, 5, 5);
    pulse_stash(1'b0, 1'b0, 0, 2'b11, 0, 1);
    expected[0*PARTITIONS+3] = 1;
    expected[1*PARTITIONS+7] = 1;
    expected[2*PARTITIONS+4] = 1;
    expected[2*PARTITIONS+2] = 1;
    expected[2*PARTITIONS+5] = 2;
    expected[2*PARTITIONS+0] = 1;
    expected[2*PARTITIONS+1] = 1;
    idle(MAX_LATENCY);
    for (int c = 0; c < STASH_COUNTERS; c++) begin
      expect_read(stash_addr(c), expected[c], $sformatf("stash counter %0d, directed events", c));
    end
    expect_stash_exact("directed stash events");

    // random events, each read within the window of the model
    keep_history = 1'b1;
    stash_random = 1'b1;
    idle(MAX_LATENCY + 2);
    for (int n = 0; n < 300; n++) begin
      int counter = $urandom_range(STASH_COUNTERS - 1);
      reg_read(stash_addr(counter), data);
      cycle = setup_cycle;
      check(
          data >= stash_history[cycle-MAX_LATENCY][counter] &&
                data <= stash_history[cycle+1][counter],
          $sformatf(
          "stash counter %0d read %0d outside [%0d, %0d]",
          counter,
          data,
          stash_history[cycle-MAX_LATENCY][counter],
          stash_history[cycle+1][counter]
          ));
    end
    stash_random = 1'b0;
    stash_events_idle();
    keep_history = 1'b0;
    stash_history.delete();
    idle(MAX_LATENCY);
    expect_stash_exact("after random stash events");
    check(stash_double_drops != 0, "no cycle with two drops for one partition");
    $display("stash events: %0d cycles with two drops in one partition", stash_double_drops);
  endtask

  // The counters are 32 bits and wrap. Each is brought next to the wrap by a
  // forced value, since events arrive at two per cycle at most.
  task automatic test_stash_wrap();
    localparam int PLACED2 = 0 * PARTITIONS + 2;
    localparam int DECLINED4 = 1 * PARTITIONS + 4;
    localparam int DROPPED6 = 2 * PARTITIONS + 6;
    localparam int DROPPED7 = 2 * PARTITIONS + 7;
    idle(MAX_LATENCY);
    stash_model[PLACED2]   = 32'hFFFF_FFFF;
    stash_model[DECLINED4] = 32'hFFFF_FFFF;
    stash_model[DROPPED6]  = 32'hFFFF_FFFE;
    stash_model[DROPPED7]  = 32'hFFFF_FFFF;
    for (int c = 0; c < STASH_COUNTERS; c++) stash_preset[c] = stash_model[c];
    force u_dut.stash_count_q = stash_preset;
    @(negedge clk);
    release u_dut.stash_count_q;
    expect_read(stash_addr(PLACED2), 32'hFFFF_FFFF, "STASH_PLACED[2] before the wrap");
    expect_read(stash_addr(DROPPED6), 32'hFFFF_FFFE, "STASH_DROPPED[6] before the wrap");

    pulse_stash(1'b1, 1'b0, 2, 2'b11, 6, 7);
    pulse_stash(1'b0, 1'b1, 4, 2'b11, 6, 6);
    pulse_stash(1'b0, 1'b0, 0, 2'b11, 7, 7);
    idle(MAX_LATENCY);
    expect_read(stash_addr(PLACED2), 32'h0000_0000, "STASH_PLACED[2] after one event past the top");
    expect_read(stash_addr(DECLINED4), 32'h0000_0000, "STASH_DECLINED[4] after the wrap");
    expect_read(stash_addr(DROPPED6), 32'h0000_0001, "STASH_DROPPED[6] after three drops from -2");
    expect_read(stash_addr(DROPPED7), 32'h0000_0002, "STASH_DROPPED[7] after three drops from -1");
    expect_stash_exact("after the stash counter wrap");
  endtask

  // Code 11 pends in bit 11, is not enabled at reset, and has its own enable.
  task automatic test_bad_stash_code();
    rb_err_t values[ERR_SOURCES];
    empty_log();
    pulse_one_error(6, ERR_BAD_STASH, 28'h805_1203);
    idle(MAX_LATENCY);
    check(!irq, "ERR_BAD_STASH raised irq_o with its enable at the reset value");
    expect_read(ERR_COUNT, 32'h0001_0800, "PENDING[11] after a bad stash");
    expect_read(ERR_FIRST, 32'hB805_1203, "ERR_FIRST of a bad stash");
    expect_read(ERR_INFO, 32'hB805_1203, "ERR_INFO of a bad stash");
    reg_write(IRQ_ENABLE, IRQ_ENABLE_RESET | 32'h0000_0800);
    check(!irq_at_access && irq, "enabling code 11 did not raise irq_o in the next cycle");
    expect_read(IRQ_ENABLE, 32'h0000_0814, "IRQ_ENABLE with bit 11");
    reg_write(ERR_COUNT, 32'h0000_0800);
    check(irq_at_access && !irq, "W1C of PENDING[11] did not drop irq_o in the next cycle");
    expect_read(ERR_COUNT, 32'h0001_0000, "after W1C of PENDING[11]");
    reg_write(IRQ_ENABLE, IRQ_ENABLE_RESET);

    // with ERR_IO in the same cycle, the lower code is logged
    foreach (values[s]) values[s] = '0;
    values[1] = make_err(ERR_BAD_STASH, 28'h01F_4000);
    values[5] = make_err(ERR_IO, 28'h001_4213);
    pulse_errors(8'b0010_0010, values);
    idle(MAX_LATENCY);
    check(!irq, "codes 10 and 11 raised irq_o with their enables at the reset value");
    expect_read(ERR_COUNT, 32'h0003_0C00, "codes 10 and 11 in one cycle");
    expect_read(ERR_INFO, 32'hA001_4213, "ERR_INFO takes code 10 over code 11");
    empty_log();
  endtask

  task automatic test_scrub_registers();
    int values[] = '{0, 1, 15, 16, 17, 256, 1000, 65535};
    int pulses_before = interval_pulses;
    int writes_before = interval_writes;
    logic [27:0] info;

    // INTERVAL reads back as written, also below 16
    foreach (values[k]) begin
      reg_write(SCRUB_INTERVAL, 32'(values[k]));
      check(scrub_interval === 16'(values[k]), $sformatf(
            "scrub_interval %0d after a write of %0d", scrub_interval, values[k]));
      expect_read(SCRUB_INTERVAL, 32'(values[k]), "SCRUB_INTERVAL as written");
    end
    reg_write(SCRUB_INTERVAL, 32'hABCD_0013);
    expect_read(SCRUB_INTERVAL, 32'h0000_0013, "SCRUB_INTERVAL reserved bits");
    check(interval_pulses - pulses_before == values.size() + 1 &&
          interval_writes - writes_before == values.size() + 1, $sformatf(
          "%0d interval pulses for %0d writes", interval_pulses - pulses_before, values.size() + 1));

    // ENABLE alone, and no interval pulse from it
    pulses_before = interval_pulses;
    reg_write(SCRUB_CTRL, 32'hFFFF_FFFE);
    expect_read(SCRUB_CTRL, '0, "SCRUB_CTRL reserved bits");
    check(scrub_enable === 1'b0, "reserved bits of SCRUB_CTRL set the enable");
    reg_write(SCRUB_CTRL, 32'h0000_0001);
    expect_read(SCRUB_CTRL, 32'h1, "SCRUB_CTRL enabled");
    check(scrub_enable === 1'b1 && scrub_outputs_ok(), "enable not out after its write");
    reg_write(SCRUB_CTRL, 32'h0000_0001);
    check(scrub_enable === 1'b1, "a second enable changed the output");
    check(interval_pulses == pulses_before, "SCRUB_CTRL writes pulsed the interval write");

    // SCRUB_SET and SCRUB_PASSES follow the scrubber and ignore writes
    for (int k = 0; k < 8; k++) begin
      scrub_set = (k == 0) ? '1 : SET_W'($urandom());
      scrub_passes = (k == 0) ? '1 : 32'($urandom());
      reg_write(SCRUB_SET, ~32'(scrub_set));
      reg_write(SCRUB_PASSES, ~scrub_passes);
      expect_read(SCRUB_SET, 32'(scrub_set), "SCRUB_SET");
      expect_read(SCRUB_PASSES, scrub_passes, "SCRUB_PASSES");
    end
    check(scrub_outputs_ok(), "writes of the read-only scrubber registers changed an output");

    // an error found by a scrub is logged with INFO bit 24 as it came
    info = 28'h000_0000;
    info[SCRUB_INFO_BIT] = 1'b1;
    info[23:16] = 8'h0D;
    info[15:0] = 16'(FILTER_SETS - 1);
    pulse_one_error(1, ERR_ECC_CORRECTED, info);
    idle(MAX_LATENCY);
    expect_read(ERR_INFO, {4'(ERR_ECC_CORRECTED), info}, "corrected error found by a scrub");
    expect_read(ERR_FIRST, {4'(ERR_ECC_CORRECTED), info}, "first error found by a scrub");
    info[23:16] = 8'h02;
    pulse_one_error(1, ERR_ECC_FATAL, info);
    idle(MAX_LATENCY);
    expect_read(ERR_INFO, {4'(ERR_ECC_FATAL), info}, "uncorrectable error found by a scrub");
    check(irq, "uncorrectable error found by a scrub raised no interrupt");
    empty_log();

    // reset clears all four, and the first access after it is an INTERVAL write
    scrub_set = '0;
    scrub_passes = '0;
    #2 rst_n = 1'b0;
    #1;
    check_in_reset("scrubber reset");
    idle(2);
    @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);
    reg_write(SCRUB_INTERVAL, 32'd20);
    check(scrub_interval_write === 1'b1 && scrub_interval === 16'd20,
          "first INTERVAL write after reset not out in the cycle after its access phase");
    reg_write(SCRUB_CTRL, 32'h1);
    check(scrub_enable === 1'b1, "first enable after reset not out");
    expect_all_registers("scrubber after reset and first writes");
    reg_write(SCRUB_CTRL, 32'h0);
    reg_write(SCRUB_INTERVAL, SCRUB_INTERVAL_RESET_VALUE);
    check(scrub_outputs_ok(), "scrubber outputs after restoring the reset values");
  endtask

  task automatic test_reset_in_traffic();
    rb_err_t values[ERR_SOURCES];
    setup_t outputs_before;
    reg_write(PART_WEIGHT + 12'h8, 32'h33);
    reg_write(IRQ_ENABLE, PENDING_ALL);
    reg_write(ECC_INJECT, 32'h0005_0301);
    reg_write(STASH_CROSS, 32'h0000_00A5);
    reg_write(BW_CTRL + 12'h8, 32'h0123_0451);
    for (int p = 0; p < PARTITIONS; p++) begin
      pulse_stash(1'b1, 1'b0, p, 2'b11, p, p);
      pulse_stash(1'b0, 1'b1, p, 2'b00, 0, 0);
    end
    traffic_random = 1'b1;
    stash_random   = 1'b1;
    foreach (values[s]) values[s] = make_err($urandom_range(CODE_HIGH, 1), 28'($urandom()));
    for (int s = 0; s < ERR_SOURCES; s++) err[s] = values[s];
    err_valid = '1;
    idle(20);
    check(irq, "no interrupt before the reset");
    begin
      int counted = 0;
      foreach (stash_model[c]) counted += int'(stash_model[c] != 0);
      check(counted == STASH_COUNTERS, $sformatf(
            "%0d of %0d stash counters are nonzero before the reset", counted, STASH_COUNTERS));
    end

    // reset in the middle of a cycle and in the middle of a read
    psel   = 1'b1;
    paddr  = COUNTERS;
    pwrite = 1'b0;
    #2 rst_n = 1'b0;
    traffic_random = 1'b0;
    stash_random   = 1'b0;
    stash_events_idle();
    err_valid = '0;
    done_valid = 1'b0;
    occupancy = '0;
    psel = 1'b0;
    #1;
    check_in_reset("reset in traffic");
    idle(3);
    check_in_reset("reset held");

    // first access is a write in the first cycle after the reset ends
    @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);
    outputs_before = setup_expected();
    reg_write(PART_WEIGHT + 12'h8, 32'h5A);
    check(setup_at_access === outputs_before && part_weight[2] == 8'h5A,
          "first write after reset not on its output in the cycle after its access phase");
    expect_all_registers("after reset in traffic");
    expect_counters_exact("after reset in traffic");
    expect_stash_exact("after reset in traffic");
  endtask

  // BW_CTRL fields read back as written, whatever value the regulator
  // applies, and the counters read straight through.
  task automatic test_regulator_registers();
    logic [31:0] values[] = '{32'h0000_0001, 32'h0000_0000, 32'h03FF_0001, 32'h0000_3FF1,
                              32'h0001_0201, 32'hFFFF_FFFF, 32'hFC00_C00E, 32'h0020_2000};
    logic [31:0] data;
    logic        error;
    setup_t      outputs_before;

    for (int p = 0; p < PARTITIONS; p++) begin
      foreach (values[k]) begin
        outputs_before = setup_expected();
        reg_write(BW_CTRL + 12'(4 * p), values[k]);
        check(setup_at_access === outputs_before, $sformatf(
              "BW_CTRL[%0d] write changed bw_ctrl_o in its access phase", p));
        check(setup_seen() === setup_expected(), $sformatf(
              "BW_CTRL[%0d] write of 0x%08h not on bw_ctrl_o in the next cycle", p, values[k]));
        expect_read(BW_CTRL + 12'(4 * p), values[k] & BW_CTRL_FIELDS,
                    $sformatf("BW_CTRL[%0d] read back", p));
      end
      check(bw_ctrl[p].enable == 1'b0 && bw_ctrl[p].rate == 10'd512 && bw_ctrl[p].burst == 10'd32,
            $sformatf("bw_ctrl_o[%0d] after writing the reset value", p));
    end

    // one partition written leaves the others alone
    reg_write(BW_CTRL + 12'h14, 32'h0155_0AB1);
    for (int p = 0; p < PARTITIONS; p++) begin
      expect_read(BW_CTRL + 12'(4 * p), (p == 5) ? 32'h0155_0AB1 : BW_CTRL_RESET,
                  $sformatf("BW_CTRL[%0d] after a write of BW_CTRL[5]", p));
    end
    check(bw_ctrl[5].enable && bw_ctrl[5].rate == 10'h0AB && bw_ctrl[5].burst == 10'h155,
          "bw_ctrl_o[5] fields");

    // counters read through, writes ignored
    for (int n = 0; n < 4; n++) begin
      for (int p = 0; p < PARTITIONS; p++) begin
        bw_reads[p] = (n == 0) ? 32'hFFFF_FFFF : $urandom();
        bw_writes[p] = (n == 1) ? 32'h8000_0000 + 32'(p) : $urandom();
        bw_throttled[p] = (n == 2) ? 32'(p) : $urandom();
      end
      for (int p = 0; p < PARTITIONS; p++) begin
        apb_transfer(1'b1, BW_READS + 12'(4 * p), ~bw_reads[p], data, error);
        check(!error, "PSLVERR on a write of BW_READS");
        apb_transfer(1'b1, BW_THROTTLED + 12'(4 * p), '1, data, error);
        check(!error, "PSLVERR on a write of BW_THROTTLED");
        expect_read(BW_READS + 12'(4 * p), bw_reads[p], $sformatf("BW_READS[%0d]", p));
        expect_read(BW_WRITES + 12'(4 * p), bw_writes[p], $sformatf("BW_WRITES[%0d]", p));
        expect_read(BW_THROTTLED + 12'(4 * p), bw_throttled[p], $sformatf("BW_THROTTLED[%0d]",
                                                                            p));
      end
    end
    check(setup_seen() === setup_expected(), "counter writes changed an output");
    for (int p = 0; p < PARTITIONS; p++) begin
      expect_read(BW_CTRL + 12'(4 * p), shadow[BW_CTRL+4*p], $sformatf(
                  "BW_CTRL[%0d] after counter writes", p));
    end
  endtask

  initial begin
    build_table();
    reset_shadow();
    idle(4);
    test_first_access_and_reset_values();
    test_decode();
    test_access_types();
    test_partition_setup();
    measure_irq_latency();
    test_irq_and_w1c();
    test_simultaneous_errors();
    test_memory_error_pair();
    test_clear_races();
    test_random_errors(300, 30, "random errors");
    test_random_errors(530, 100, "saturating errors");
    test_ecc_injection();
    test_counters_under_traffic();
    test_counter_wrap();
    test_bad_stash_code();
    test_stash_counters();
    test_stash_per_partition();
    test_stash_wrap();
    test_regulator_registers();
    test_scrub_registers();
    test_reset_in_traffic();

    if (failures == 0) begin
      $display("PASS rb_regs");
    end else begin
      $display("FAIL rb_regs: %0d checks failed", failures);
      $fatal(1, "rb_regs test failed");
    end
    $finish;
  end

  initial begin
    #2_000_000_000;
    $display("FAIL rb_regs: timeout");
    $fatal(1, "timeout");
  end

endmodule
