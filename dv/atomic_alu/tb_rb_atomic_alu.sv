// Atomic ALU test against a byte-level model of the Atomic transaction.
`timescale 1ns / 1ps

module tb_rb_atomic_alu;
  import rb_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int LATENCY = 3;  // cycles from valid_i to valid_o
  localparam int OPS = 7;
  localparam int SIZES = 4;
  localparam int RANDOM_OPS = 20000;
  localparam int CYCLE_LIMIT = 200000;
  localparam int COMPARE_BYTE = 8;  // CAS compare value starts at data byte 8

  typedef logic [LINE_BITS-1:0] line_t;
  typedef logic [HTID_W-1:0] tag_t;

  typedef struct {
    rb_atomic_op_e op;
    int            size;
    int            offset;
    line_t         line;
    line_t         data;
    int            gap;     // idle cycles before this operation
  } stimulus_t;

  typedef struct {
    stimulus_t stimulus;
    tag_t      tag;
    int        due;       // cycle at whose end valid_o must be seen
    line_t     new_line;
    line_t     old_line;
  } expected_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #HALF_PERIOD clk = ~clk;

  // DUT SIGNALS
  logic                         valid_in = 1'b0;
  rb_atomic_op_e                op_in;
  logic          [         1:0] size_in;
  logic          [OFFSET_W-1:0] offset_in;
  tag_t                         tag_in;
  line_t                        line_in;
  line_t                        data_in;
  logic                         valid_out;
  tag_t                         tag_out;
  line_t                        line_out;
  line_t                        old_out;

  rb_atomic_alu u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (valid_in),
      .op_i    (op_in),
      .size_i  (size_in),
      .offset_i(offset_in),
      .tag_i   (tag_in),
      .line_i  (line_in),
      .data_i  (data_in),
      .valid_o (valid_out),
      .tag_o   (tag_out),
      .line_o  (line_out),
      .old_o   (old_out)
  );

  // CHECKING
  int failures = 0;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      failures++;
      $error("%s", what);
      if (failures >= 20)
        $fatal(1, "FAIL tb_rb_atomic_alu: stopped after %0d failed checks", failures);
    end
  endfunction

  // REFERENCE MODEL
  // Written from the operand layout of the Atomic transaction: n bytes at
  // offset o, little-endian, operand in data bytes 0 to n-1, compare value in
  // data bytes 8 to 8+n-1, old value returned in bytes 0 to n-1.
  function automatic longint signed_value(longint unsigned value, int bytes);
    longint shifted;
    shifted = value << (64 - 8 * bytes);
    return shifted >>> (64 - 8 * bytes);
  endfunction

  function automatic void model(input stimulus_t s, output line_t new_line, output line_t old_line);
    int bytes;
    longint unsigned old_value;
    longint unsigned operand;
    longint unsigned compare;
    longint unsigned value;
    bytes = 1 << s.size;
    old_value = 0;
    operand = 0;
    compare = 0;
    for (int i = 0; i < bytes; i++) begin
      old_value[8*i+:8] = s.line[8*(s.offset+i)+:8];
      operand[8*i+:8]   = s.data[8*i+:8];
      compare[8*i+:8]   = s.data[8*(COMPARE_BYTE+i)+:8];
    end
    case (s.op)
      AOP_ADD: value = old_value + operand;
      AOP_SMIN:
      value = (signed_value(old_value, bytes) < signed_value(operand, bytes)) ? old_value : operand;
      AOP_SMAX:
      value = (signed_value(old_value, bytes) > signed_value(operand, bytes)) ? old_value : operand;
      AOP_UMIN: value = (old_value < operand) ? old_value : operand;
      AOP_UMAX: value = (old_value > operand) ? old_value : operand;
      AOP_SWAP: value = operand;
      AOP_CAS: value = (old_value == compare) ? operand : old_value;
      default: $fatal(1, "FAIL tb_rb_atomic_alu: the test drew opcode %0d", s.op);
    endcase
    new_line = s.line;
    old_line = '0;
    for (int i = 0; i < bytes; i++) begin
      new_line[8*(s.offset+i)+:8] = value[8*i+:8];
      old_line[8*i+:8] = old_value[8*i+:8];
    end
  endfunction

  // STIMULUS HELPERS
  function automatic line_t random_line();
    line_t line;
    for (int w = 0; w < LINE_BITS / 32; w++) line[32*w+:32] = $urandom();
    return line;
  endfunction

  function automatic longint unsigned random_word();
    return {$urandom(), $urandom()};
  endfunction

  function automatic longint unsigned size_bits(int size);
    return (size == 3) ? '1 : ((64'd1 << (8 << size)) - 1);
  endfunction

  // Places value in the n bytes at offset and keeps every other byte.
  function automatic line_t place(line_t line, int byte_index, int size, longint unsigned value);
    for (int i = 0; i < (1 << size); i++) line[8*(byte_index+i)+:8] = value[8*i+:8];
    return line;
  endfunction

  function automatic longint unsigned read_value(line_t line, int byte_index, int size);
    longint unsigned value = 0;
    for (int i = 0; i < (1 << size); i++) value[8*i+:8] = line[8*(byte_index+i)+:8];
    return value;
  endfunction

  function automatic int random_offset(int size);
    return $urandom_range(LINE_BYTES / (1 << size) - 1) << size;
  endfunction

  // Random lines with the old value, operand and compare value placed. Data
  // bits outside the operand and compare value stay random, since the ALU
  // must ignore them.
  function automatic stimulus_t make_op(rb_atomic_op_e op, int size, int offset,
                                        longint unsigned old_value, longint unsigned operand,
                                        longint unsigned compare, int gap);
    stimulus_t s;
    s.op = op;
    s.size = size;
    s.offset = offset;
    s.line = place(random_line(), offset, size, old_value);
    s.data = place(place(random_line(), 0, size, operand), COMPARE_BYTE, size, compare);
    s.gap = gap;
    return s;
  endfunction

  // Edge values of one size: zero, one, all ones, the signed limits and their
  // neighbours, and for 64 bits the values around the carry out of bit 31.
  function automatic void edge_values(int size, ref longint unsigned values[$]);
    longint unsigned all_ones = size_bits(size);
    longint unsigned sign_bit = (all_ones >> 1) + 1;
    values = {0, 1, 2, all_ones, all_ones - 1, sign_bit, sign_bit + 1, sign_bit - 1, sign_bit - 2};
    if (size == 3) begin
      values.push_back(64'h0000_0000_FFFF_FFFF);
      values.push_back(64'h0000_0001_0000_0000);
      values.push_back(64'h0000_0000_8000_0000);
      values.push_back(64'h0000_0000_7FFF_FFFF);
      values.push_back(64'hFFFF_FFFF_0000_0000);
      values.push_back(64'h0000_0001_FFFF_FFFF);
    end
  endfunction

  // DRIVER AND MONITOR
  // One process drives at the falling edge and checks the outputs of the
  // rising edge before it, so the two never race.
  stimulus_t stimulus[$];
  expected_t expected[$];
  int cycle = 0;
  int issued = 0;
  int checked = 0;
  int dropped = 0;
  int resets = 0;
  int back_to_back = 0;
  int first_after_reset = 0;
  int checked_by_op[OPS];
  int checked_by_size[SIZES];
  int cas_equal = 0;
  bit last_cycle_valid = 1'b0;
  bit reset_released = 1'b0;
  tag_t next_tag = '0;

  always @(posedge clk) cycle++;

  // An operation in flight when reset is asserted is lost.
  always @(negedge rst_n) begin
    dropped += expected.size();
    expected.delete();
  end

  function automatic string describe(stimulus_t s);
    return $sformatf(
        "cycle %0d: %s size %0d offset %0d old 0x%0h operand 0x%0h compare 0x%0h",
        cycle,
        s.op.name(),
        s.size,
        s.offset,
        read_value(
            s.line, s.offset, s.size
        ),
        read_value(
            s.data, 0, s.size
        ),
        read_value(
            s.data, COMPARE_BYTE, s.size
        )
    );
  endfunction

  task automatic check_outputs();
    if (!rst_n) begin
      check(valid_out === 1'b0, $sformatf("valid_o is %b in reset at cycle %0d", valid_out, cycle));
      return;
    end
    check(!$isunknown(valid_out), $sformatf("valid_o unknown at cycle %0d", cycle));
    if (expected.size() != 0 && expected[0].due < cycle) begin
      check(
          1'b0, $sformatf(
          "operation with tag %0d due at cycle %0d never came out", expected[0].tag, expected[0].due
          ));
      void'(expected.pop_front());
    end
    if (valid_out === 1'b1) begin
      expected_t e;
      string what;
      if (expected.size() == 0 || expected[0].due != cycle) begin
        check(1'b0, $sformatf("valid_o at cycle %0d with no operation due", cycle));
        return;
      end
      e = expected.pop_front();
      what = describe(e.stimulus);
      check(tag_out === e.tag, $sformatf("%s: tag %0d, expected %0d", what, tag_out, e.tag));
      check(line_out === e.new_line, $sformatf(
            "%s: line 0x%0128h, expected 0x%0128h", what, line_out, e.new_line));
      check(old_out === e.old_line, $sformatf(
            "%s: old-value line 0x%0128h, expected 0x%0128h", what, old_out, e.old_line));
      checked++;
      checked_by_op[e.stimulus.op]++;
      checked_by_size[e.stimulus.size]++;
      if (e.stimulus.op == AOP_CAS && e.new_line != e.stimulus.line) cas_equal++;
    end else if (expected.size() != 0) begin
      check(expected[0].due != cycle, $sformatf(
            "cycle %0d: valid_o low, operation with tag %0d due", cycle, expected[0].tag));
    end
  endtask

  // Idle inputs carry X, so that any use of them without valid_i shows.
  task automatic drive_idle();
    valid_in  = 1'b0;
    op_in     = rb_atomic_op_e'('x);
    size_in   = 'x;
    offset_in = 'x;
    tag_in    = 'x;
    line_in   = 'x;
    data_in   = 'x;
  endtask

  task automatic drive_next();
    stimulus_t s;
    expected_t e;
    if (!rst_n || stimulus.size() == 0 || stimulus[0].gap > 0) begin
      if (rst_n && stimulus.size() != 0) stimulus[0].gap--;
      drive_idle();
      last_cycle_valid = 1'b0;
      return;
    end
    s = stimulus.pop_front();
    valid_in = 1'b1;
    op_in = s.op;
    size_in = 2'(s.size);
    offset_in = OFFSET_W'(s.offset);
    tag_in = next_tag;
    line_in = s.line;
    data_in = s.data;
    e.stimulus = s;
    e.tag = next_tag;
    e.due = cycle + LATENCY;
    model(s, e.new_line, e.old_line);
    expected.push_back(e);
    next_tag++;
    issued++;
    if (last_cycle_valid) back_to_back++;
    if (reset_released) first_after_reset++;
    last_cycle_valid = 1'b1;
  endtask

  always @(negedge clk) begin
    check_outputs();
    drive_next();
    if (rst_n) reset_released = 1'b0;
  end

  task automatic wait_drained();
    while (stimulus.size() != 0 || expected.size() != 0) @(negedge clk);
  endtask

  // Asserts reset between edges for a few cycles and releases it so that the
  // next operation is presented in the first cycle after reset.
  task automatic pulse_reset(int cycles);
    @(posedge clk);
    #2 rst_n = 1'b0;
    resets++;
    repeat (cycles) @(posedge clk);
    #2 rst_n = 1'b1;
    reset_released = 1'b1;
    if (stimulus.size() != 0) stimulus[0].gap = 0;
  endtask

  // PHASES
  // Every opcode, size and aligned offset with random values, back to back.
  task automatic sweep_offsets();
    for (int op = 0; op < OPS; op++) begin
      for (int size = 0; size < SIZES; size++) begin
        for (int offset = 0; offset < LINE_BYTES; offset += 1 << size) begin
          longint unsigned old_value = random_word();
          longint unsigned compare = $urandom_range(1) ? old_value : random_word();
          stimulus.push_back(
              make_op(rb_atomic_op_e'(op), size, offset, old_value, random_word(), compare, 0));
        end
      end
    end
  endtask

  // Every pair of edge values as old value and operand, and as old value and
  // compare value for CAS, at random offsets and with short random gaps.
  task automatic edge_pairs();
    longint unsigned values[$];
    for (int size = 0; size < SIZES; size++) begin
      edge_values(size, values);
      foreach (values[a]) begin
        foreach (values[b]) begin
          for (int op = 0; op < OPS; op++) begin
            longint unsigned operand = values[b];
            longint unsigned compare = random_word();
            int offset = random_offset(size);
            int gap = ($urandom_range(3) == 0) ? 1 : 0;
            if (op == AOP_CAS) begin
              operand = random_word();
              compare = values[b];
            end
            stimulus.push_back(
                make_op(rb_atomic_op_e'(op), size, offset, values[a], operand, compare, gap));
          end
        end
      end
    end
  endtask

  // Random opcodes and values in bursts and gaps. Equal values are drawn
  // often, since random words hardly ever meet.
  task automatic random_traffic(int count);
    longint unsigned values[$];
    for (int n = 0; n < count; n++) begin
      rb_atomic_op_e op = rb_atomic_op_e'($urandom_range(OPS - 1));
      int size = $urandom_range(SIZES - 1);
      longint unsigned old_value = random_word();
      longint unsigned operand = random_word();
      longint unsigned compare = random_word();
      int gap = ($urandom_range(3) == 0) ? $urandom_range(4) : 0;
      if ($urandom_range(3) == 0) begin
        edge_values(size, values);
        old_value = values[$urandom_range(values.size()-1)];
        operand   = values[$urandom_range(values.size()-1)];
      end
      if ($urandom_range(1) == 0)
        compare = old_value ^ (($urandom_range(2) == 0) ? 64'd1 << $urandom_range(63) : 64'd0);
      if ($urandom_range(7) == 0) operand = old_value;
      stimulus.push_back(make_op(op, size, random_offset(size), old_value, operand, compare, gap));
    end
  endtask

  // MAIN
  initial begin
    drive_idle();
    #1 rst_n = 1'b0;
    resets++;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    reset_released = 1'b1;

    sweep_offsets();
    wait_drained();

    edge_pairs();
    wait_drained();

    // reset twice in mid-stream, each followed by back-to-back traffic
    random_traffic(RANDOM_OPS);
    wait (issued > 2000);
    pulse_reset(2);
    wait (issued > 9000);
    pulse_reset(1);
    wait_drained();

    repeat (LATENCY + 2) @(negedge clk);
    check(expected.size() == 0, "operations left in flight at the end");
    check(dropped > 0, "no operation was in flight at a mid-stream reset");
    check(first_after_reset == resets, $sformatf(
          "only %0d of %0d resets had an operation in the first cycle after",
          first_after_reset,
          resets
          ));
    check(back_to_back > checked / 2, "too few back-to-back operations");
    check(cas_equal > 1000, $sformatf("only %0d CAS operations with an equal compare", cas_equal));
    for (int op = 0; op < OPS; op++) begin
      check(checked_by_op[op] > 1000, $sformatf(
            "only %0d operations of opcode %0d", checked_by_op[op], op));
    end
    if (failures != 0) $fatal(1, "FAIL tb_rb_atomic_alu: %0d failed checks", failures);
    $display("PASS tb_rb_atomic_alu: %0d operations checked, %0d of them back to back, %0d cycles",
             checked, back_to_back, cycle);
    $display("PASS %0d CAS swaps, %0d operations lost to %0d resets", cas_equal, dropped, resets);
    $display("PASS per size: 8-bit %0d, 16-bit %0d, 32-bit %0d, 64-bit %0d", checked_by_size[0],
             checked_by_size[1], checked_by_size[2], checked_by_size[3]);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $fatal(1, "FAIL tb_rb_atomic_alu: cycle watchdog after %0d cycles", CYCLE_LIMIT);
  end

endmodule
