// Unit testbench of the atomic unit, with models of the trackers and the data buffer around it.
`timescale 1ns / 1ps

module tb_rb_atomic;
  import rb_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int SAMPLE_DELAY = 4;  // after the falling edge, one before the rising edge
  localparam int CYCLE_LIMIT = 400000;
  localparam int OPS = 7;
  localparam int SIZES = 4;
  localparam int COMPARE_BYTE = 8;  // CAS compare value starts at data byte 8
  localparam int RUNS_IN_FLIGHT = 4;  // runs between the buffer read and the result write
  localparam int RELEASE_LIMIT = 64;  // cycles from a release alone to its done event
  localparam int STEP_LIMIT = 2000;  // cycles any one step may wait under backpressure
  localparam int RESULT_READY = 8;  // cycles from a run's buffer read until its result surely waits

  typedef logic [LINE_BITS-1:0] line_t;

  typedef enum int {
    S_SLOT,       // asks for a slot
    S_SLOT_DONE,  // reserved, slot_done due
    S_OPERAND,    // DataPull out, AtomicData on its way
    S_RUN,        // operand in, asks for a run or a release alone
    S_ALU,        // run taken, result write and line_done due
    S_MEMORY,     // line written to memory
    S_OLD,        // asks for the old-value write
    S_OLD_DONE,   // old write or release taken, old_done due
    S_FINISHED,
    S_DROPPED     // lost to a reset
  } step_e;

  typedef struct {
    int            htid;
    rb_atomic_op_e op;
    int            size;
    int            offset;
    bit            poison;      // memory read failed, release without a run
    bit            hold;        // stays at S_OPERAND until the test lets it go
    line_t         line;        // buffer line when the run is asked for
    line_t         operand;     // AtomicData
    line_t         new_line;
    line_t         old_line;
    step_e         step;
    int            due;         // cycle of the next action or expected event
    int            since;       // cycle the current step began
    bit            written;     // the write of the current step was taken
    int            old_cycle;   // cycle of the old handshake
    int            read_cycle;  // cycle of the run's buffer read
  } op_t;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  logic                            slot_valid;
  logic                            slot_ready;
  logic           [    HTID_W-1:0] slot_htid;
  logic                            slot_done_valid;
  logic           [    HTID_W-1:0] slot_done_htid;
  logic                            operand_valid;
  logic           [    HTID_W-1:0] operand_htid;
  line_t                           operand_data;
  logic                            run_valid;
  logic                            run_ready;
  rb_atomic_run_t                  run;
  logic                            line_done_valid;
  logic           [    HTID_W-1:0] line_done_htid;
  logic                            old_valid;
  logic                            old_ready;
  logic           [    HTID_W-1:0] old_htid;
  logic                            old_write;
  logic                            old_done_valid;
  logic           [    HTID_W-1:0] old_done_htid;
  logic                            buf_rd_valid;
  logic                            buf_rd_ready;
  logic           [    HTID_W-1:0] buf_rd_htid;
  line_t                           buf_rd_data;
  logic                            buf_wr_valid;
  logic                            buf_wr_ready;
  logic           [    HTID_W-1:0] buf_wr_htid;
  logic           [LINE_BYTES-1:0] buf_wr_strb;
  line_t                           buf_wr_data;

  rb_atomic u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .slot_valid_i     (slot_valid),
      .slot_ready_o     (slot_ready),
      .slot_htid_i      (slot_htid),
      .slot_done_valid_o(slot_done_valid),
      .slot_done_htid_o (slot_done_htid),
      .operand_valid_i  (operand_valid),
      .operand_htid_i   (operand_htid),
      .operand_data_i   (operand_data),
      .run_valid_i      (run_valid),
      .run_ready_o      (run_ready),
      .run_i            (run),
      .line_done_valid_o(line_done_valid),
      .line_done_htid_o (line_done_htid),
      .old_valid_i      (old_valid),
      .old_ready_o      (old_ready),
      .old_htid_i       (old_htid),
      .old_write_i      (old_write),
      .old_done_valid_o (old_done_valid),
      .old_done_htid_o  (old_done_htid),
      .buf_rd_valid_o   (buf_rd_valid),
      .buf_rd_ready_i   (buf_rd_ready),
      .buf_rd_htid_o    (buf_rd_htid),
      .buf_rd_data_i    (buf_rd_data),
      .buf_wr_valid_o   (buf_wr_valid),
      .buf_wr_ready_i   (buf_wr_ready),
      .buf_wr_htid_o    (buf_wr_htid),
      .buf_wr_strb_o    (buf_wr_strb),
      .buf_wr_data_o    (buf_wr_data)
  );

  // MODEL STATE
  op_t ops[$];
  int by_htid[int];  // HTID -> op of the live atomic
  line_t buffer[int];  // data-buffer line per HTID
  int read_order[$];  // runs taken and not yet read, oldest first
  int result_order[$];  // runs taken whose result is not yet written
  int slots_min;  // held from reservation to the old handshake
  int slots_max;  // held from reservation to old_done
  int slot_cur;  // op presented on each request port, or -1
  int run_cur;
  int old_cur;
  bit read_return;  // a buffer read was granted last cycle
  int read_return_htid;
  int cycle;
  int errors;

  // TEST CONTROLS
  int rd_pct;  // buffer read port grant
  int wr_pct;  // buffer write port grant
  int poison_pct;
  int operand_gap_max;
  int memory_gap_max;
  bit released;  // reset has just been released

  // COUNTERS
  int finished_by_kind[OPS][SIZES];
  int finished;
  int releases;
  int cas_swapped;
  int cas_kept;
  int dropped;
  int resets;
  int first_slots;  // slot handshakes in the first cycle after reset
  int slot_waits;  // cycles a slot request saw no free slot
  int full_slots;  // cycles with every slot held
  int runs_peak;
  int result_first;  // cycles a ready result and an old-value line both waited for the port

  // HELPERS
  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors >= 20) $fatal(1, "FAIL tb_rb_atomic: stopped after %0d errors", errors);
  endtask

  function automatic line_t random_line();
    line_t line;
    for (int w = 0; w < LINE_BITS / 32; w++) line[32*w+:32] = $urandom();
    return line;
  endfunction

  function automatic longint unsigned value_at(line_t line, int first, int bytes);
    longint unsigned value = 0;
    for (int i = 0; i < bytes; i++) value[8*i+:8] = line[8*(first+i)+:8];
    return value;
  endfunction

  function automatic line_t place(line_t line, int first, int bytes, longint unsigned value);
    for (int i = 0; i < bytes; i++) line[8*(first+i)+:8] = value[8*i+:8];
    return line;
  endfunction

  function automatic longint signed_of(longint unsigned value, int bytes);
    longint shifted;
    shifted = value << (64 - 8 * bytes);
    return shifted >>> (64 - 8 * bytes);
  endfunction

  function automatic logic [LINE_BYTES-1:0] operand_mask(op_t o);
    return LINE_BYTES'(((65'd1 << (1 << o.size)) - 1) << o.offset);
  endfunction

  // REFERENCE
  // n = 2^size bytes at the offset, little-endian. The operand is AtomicData bytes 0 to n-1 and
  // the compare value bytes 8 to 8+n-1. Every operation writes the line, and the old value
  // comes back in bytes 0 to n-1 of an otherwise zero line.
  function automatic void reference(ref op_t o);
    int              bytes;
    longint unsigned old_value;
    longint unsigned operand;
    longint unsigned compare;
    longint unsigned value;
    bytes     = 1 << o.size;
    old_value = value_at(o.line, o.offset, bytes);
    operand   = value_at(o.operand, 0, bytes);
    compare   = value_at(o.operand, COMPARE_BYTE, bytes);
    unique case (o.op)
      AOP_ADD: value = old_value + operand;
      AOP_SMIN:
      value = (signed_of(old_value, bytes) < signed_of(operand, bytes)) ? old_value : operand;
      AOP_SMAX:
      value = (signed_of(old_value, bytes) > signed_of(operand, bytes)) ? old_value : operand;
      AOP_UMIN: value = (old_value < operand) ? old_value : operand;
      AOP_UMAX: value = (old_value > operand) ? old_value : operand;
      AOP_SWAP: value = operand;
      AOP_CAS: value = (old_value == compare) ? operand : old_value;
      default: $fatal(1, "FAIL tb_rb_atomic: the test drew opcode %0d", o.op);
    endcase
    o.new_line = place(o.line, o.offset, bytes, value);
    o.old_line = place('0, 0, bytes, old_value);
  endfunction

  // Edge values make the signed and unsigned orders disagree and carry across bytes.
  function automatic longint unsigned pick_value(int size);
    longint unsigned ones;
    longint unsigned sign;
    int              kind;
    ones = (size == 3) ? '1 : ((64'd1 << (8 << size)) - 1);
    sign = (ones >> 1) + 1;
    kind = $urandom_range(7);
    unique case (kind)
      0: return 0;
      1: return ones;
      2: return sign;
      3: return sign - 1;
      4: return 1;
      default: return {$urandom(), $urandom()} & ones;
    endcase
  endfunction

  // OPERATIONS
  function automatic int free_htid();
    int htid;
    do htid = $urandom_range(TRACKERS - 1); while (by_htid.exists(htid));
    return htid;
  endfunction

  function automatic int add_op(rb_atomic_op_e op, int size, bit poison, bit hold);
    op_t             o;
    longint unsigned old_value;
    o.htid    = free_htid();
    o.op      = op;
    o.size    = size;
    o.offset  = $urandom_range(LINE_BYTES / (1 << size) - 1) << size;
    o.poison  = poison;
    o.hold    = hold;
    old_value = pick_value(size);
    o.line    = place(random_line(), o.offset, 1 << size, old_value);
    o.operand = place(random_line(), 0, 1 << size, pick_value(size));
    if (op == AOP_CAS && chance(50)) begin
      o.operand = place(o.operand, COMPARE_BYTE, 1 << size, old_value);
    end
    if (chance(10)) o.operand = place(o.operand, 0, 1 << size, old_value);
    reference(o);
    o.step          = S_SLOT;
    o.due           = cycle;
    o.since         = cycle;
    o.written       = 1'b0;
    o.old_cycle     = -1;
    o.read_cycle    = -1;
    by_htid[o.htid] = ops.size();
    // The line is not in the buffer before the run is asked for, so an early read shows. A
    // poisoned line is in place from the start and must stay as it is.
    buffer[o.htid]  = poison ? o.line : random_line();
    ops.push_back(o);
    return ops.size() - 1;
  endfunction

  function automatic int add_random_op();
    rb_atomic_op_e op;
    int            size;
    op   = rb_atomic_op_e'($urandom_range(OPS - 1));
    size = $urandom_range(SIZES - 1);
    return add_op(op, size, chance(poison_pct), 1'b0);
  endfunction

  function automatic void enter(int id, step_e step, int due);
    ops[id].step    = step;
    ops[id].due     = due;
    ops[id].since   = cycle;
    ops[id].written = 1'b0;
  endfunction

  function automatic void finish(int id);
    op_t o;
    o = ops[id];
    enter(id, S_FINISHED, cycle);
    by_htid.delete(o.htid);
    finished++;
    if (o.poison) begin
      releases++;
    end else begin
      finished_by_kind[o.op][o.size]++;
      if (o.op == AOP_CAS) begin
        if (o.new_line != o.line) cas_swapped++;
        else cas_kept++;
      end
    end
  endfunction

  function automatic int live_ops();
    return by_htid.num();
  endfunction

  // Picks a random op waiting at the step whose time has come.
  function automatic int pick(step_e step);
    int ready_ids[$];
    foreach (by_htid[h]) begin
      op_t o;
      o = ops[by_htid[h]];
      if (o.step == step && o.due <= cycle && !(o.hold && step == S_OPERAND))
        ready_ids.push_back(by_htid[h]);
    end
    if (ready_ids.size() == 0) return -1;
    return ready_ids[$urandom_range(ready_ids.size()-1)];
  endfunction

  // DRIVER
  // Inputs change at the falling edge. A request stays presented until it is taken.
  task automatic drive();
    slot_valid    = 1'b0;
    slot_htid     = 'x;
    operand_valid = 1'b0;
    operand_htid  = 'x;
    operand_data  = 'x;
    run_valid     = 1'b0;
    run           = 'x;
    old_valid     = 1'b0;
    old_htid      = 'x;
    old_write     = 1'b0;
    buf_rd_data   = read_return ? buffer[read_return_htid] : 'x;
    read_return   = 1'b0;
    buf_rd_ready  = chance(rd_pct);
    buf_wr_ready  = chance(wr_pct);

    // Slot and release requests presented in reset must not be taken. A run is not presented,
    // because the buffer read may follow it without a register.
    if (!rst_n) begin
      slot_valid = chance(50);
      slot_htid  = HTID_W'($urandom_range(TRACKERS - 1));
      old_valid  = chance(50);
      old_htid   = HTID_W'($urandom_range(TRACKERS - 1));
      old_write  = chance(50);
      return;
    end

    if (slot_cur < 0) slot_cur = pick(S_SLOT);
    if (slot_cur >= 0) begin
      slot_valid = 1'b1;
      slot_htid  = HTID_W'(ops[slot_cur].htid);
    end

    begin
      int id;
      id = pick(S_OPERAND);
      if (id >= 0) begin
        operand_valid = 1'b1;
        operand_htid  = HTID_W'(ops[id].htid);
        operand_data  = ops[id].operand;
        enter(id, S_RUN, cycle + 2 + $urandom_range(operand_gap_max));
      end
    end

    // a poisoned atomic skips the run and releases its slot
    begin
      int id;
      id = pick(S_RUN);
      if (id >= 0 && ops[id].poison) enter(id, S_OLD, cycle);
    end

    if (run_cur < 0) begin
      run_cur = pick(S_RUN);
      if (run_cur >= 0 && ops[run_cur].poison) run_cur = -1;
      if (run_cur >= 0) buffer[ops[run_cur].htid] = ops[run_cur].line;
    end
    if (run_cur >= 0) begin
      run_valid  = 1'b1;
      run        = '0;
      run.htid   = HTID_W'(ops[run_cur].htid);
      run.op     = ops[run_cur].op;
      run.size   = 2'(ops[run_cur].size);
      run.offset = OFFSET_W'(ops[run_cur].offset);
    end

    if (old_cur < 0) old_cur = pick(S_OLD);
    if (old_cur >= 0) begin
      old_valid = 1'b1;
      old_htid  = HTID_W'(ops[old_cur].htid);
      old_write = !ops[old_cur].poison;
    end
  endtask

  // MONITOR
  // Sampled just before the rising edge, once every input and output has settled.
  task automatic check_reset_outputs();
    if (slot_done_valid !== 1'b0 || line_done_valid !== 1'b0 || old_done_valid !== 1'b0
        || buf_rd_valid !== 1'b0 || buf_wr_valid !== 1'b0) begin
      fail("a valid output is high in reset");
    end
  endtask

  task automatic check_known();
    logic [7:0] handshakes;
    handshakes = {
      slot_ready,
      slot_done_valid,
      run_ready,
      line_done_valid,
      old_ready,
      old_done_valid,
      buf_rd_valid,
      buf_wr_valid
    };
    if ($isunknown(handshakes)) begin
      fail("a handshake output is unknown");
    end
    if (slot_done_valid === 1'b1 && $isunknown(slot_done_htid)) fail("slot_done HTID unknown");
    if (line_done_valid === 1'b1 && $isunknown(line_done_htid)) fail("line_done HTID unknown");
    if (old_done_valid === 1'b1 && $isunknown(old_done_htid)) fail("old_done HTID unknown");
    if (buf_rd_valid === 1'b1 && $isunknown(buf_rd_htid)) fail("buffer read HTID unknown");
    if (buf_wr_valid === 1'b1 && $isunknown({buf_wr_htid, buf_wr_strb})) begin
      fail("buffer write HTID or strobes unknown");
    end
  endtask

  // Done events come exactly when due, except a release alone, which has a window.
  task automatic check_events();
    int id;
    if (slot_done_valid) begin
      id = by_htid.exists(int'(slot_done_htid)) ? by_htid[int'(slot_done_htid)] : -1;
      if (id < 0 || ops[id].step != S_SLOT_DONE || ops[id].due != cycle) begin
        fail($sformatf("slot_done for HTID %0d, which expects none now", slot_done_htid));
      end else begin
        enter(id, S_OPERAND, cycle + 1 + $urandom_range(operand_gap_max));
      end
    end

    if (line_done_valid) begin
      id = by_htid.exists(int'(line_done_htid)) ? by_htid[int'(line_done_htid)] : -1;
      if (id < 0 || ops[id].step != S_ALU || !ops[id].written || ops[id].due != cycle) begin
        fail($sformatf("line_done for HTID %0d, which expects none now", line_done_htid));
      end else begin
        if (buffer[ops[id].htid] !== ops[id].new_line) begin
          fail($sformatf(
               "%s size %0d offset %0d on HTID %0d: line %h, expected %h",
               ops[id].op.name(),
               ops[id].size,
               ops[id].offset,
               ops[id].htid,
               buffer[ops[id].htid],
               ops[id].new_line
               ));
        end
        enter(id, S_MEMORY, cycle + 1 + $urandom_range(memory_gap_max));
      end
    end

    if (old_done_valid) begin
      id = by_htid.exists(int'(old_done_htid)) ? by_htid[int'(old_done_htid)] : -1;
      if (id < 0 || ops[id].step != S_OLD_DONE) begin
        fail($sformatf("old_done for HTID %0d, which expects none", old_done_htid));
      end else if (!ops[id].poison && (!ops[id].written || ops[id].due != cycle)) begin
        fail($sformatf("old_done for HTID %0d before its old line was written", old_done_htid));
      end else if (ops[id].poison && cycle <= ops[id].old_cycle) begin
        fail($sformatf("old_done for HTID %0d in the cycle of its release", old_done_htid));
      end else begin
        line_t want;
        want = ops[id].poison ? ops[id].line : ops[id].old_line;
        if (buffer[ops[id].htid] !== want) begin
          fail($sformatf(
               "%s size %0d on HTID %0d: old-value line %h, expected %h",
               ops[id].op.name(),
               ops[id].size,
               ops[id].htid,
               buffer[ops[id].htid],
               want
               ));
        end
        slots_max--;
        finish(id);
      end
    end

    // missed events
    foreach (by_htid[h]) begin
      op_t o;
      o = ops[by_htid[h]];
      if (o.step == S_SLOT_DONE && o.due < cycle) begin
        fail($sformatf("no slot_done for HTID %0d a cycle after its reservation", o.htid));
        enter(by_htid[h], S_OPERAND, cycle);
      end
      if (o.step inside {S_ALU, S_OLD_DONE} && o.written && !(o.step == S_OLD_DONE && o.poison)
          && o.due < cycle) begin
        fail($sformatf("no done event for HTID %0d a cycle after its buffer write", o.htid));
        enter(by_htid[h], S_FINISHED, cycle);
      end
      if (o.step == S_OLD_DONE && o.poison && cycle - o.old_cycle > RELEASE_LIMIT) begin
        fail($sformatf("release of HTID %0d not done after %0d cycles", o.htid, RELEASE_LIMIT));
        enter(by_htid[h], S_FINISHED, cycle);
      end
      if (o.step != S_FINISHED && !o.hold && cycle - o.since > STEP_LIMIT) begin
        fail($sformatf("HTID %0d stuck at step %s", o.htid, o.step.name()));
        enter(by_htid[h], S_FINISHED, cycle);
      end
    end
  endtask

  task automatic check_handshakes();
    // slot reservation
    if (slot_valid && slot_ready) begin
      if (released) first_slots++;
      enter(slot_cur, S_SLOT_DONE, cycle + 1);
      slots_min++;
      slots_max++;
      slot_cur = -1;
    end

    // run, and the buffer read it makes
    // A run counts as in flight from its handshake until its line_done at the latest.
    begin
      int in_flight;
      in_flight = 0;
      foreach (by_htid[h]) if (ops[by_htid[h]].step == S_ALU) in_flight++;
      if (run_valid && !run_ready && buf_rd_ready && in_flight < RUNS_IN_FLIGHT) begin
        fail($sformatf("run refused with the read port granted and %0d runs in flight", in_flight));
      end
    end
    if (run_valid && run_ready) begin
      read_order.push_back(run_cur);
      result_order.push_back(run_cur);
      if (result_order.size() > RUNS_IN_FLIGHT) begin
        fail($sformatf(
             "%0d runs in flight between the read and the result write", result_order.size()));
      end
      if (result_order.size() > runs_peak) runs_peak = result_order.size();
      enter(run_cur, S_ALU, cycle);
      run_cur = -1;
    end
    if (buf_rd_valid && buf_rd_ready) begin
      if (read_order.size() != 0 && ops[read_order[0]].htid == int'(buf_rd_htid)) begin
        ops[read_order[0]].read_cycle = cycle;
        void'(read_order.pop_front());
        read_return      = 1'b1;
        read_return_htid = int'(buf_rd_htid);
      end else if (!(run_valid && run.htid == buf_rd_htid)) begin
        fail($sformatf("buffer read of HTID %0d with no run waiting for it", buf_rd_htid));
      end
    end

    // Results go to the write port ahead of old-value lines.
    begin
      bit result_waits;
      bit old_waits;
      int writer;
      result_waits = 1'b0;
      old_waits    = 1'b0;
      foreach (result_order[i]) begin
        op_t o;
        o = ops[result_order[i]];
        if (o.read_cycle >= 0 && cycle - o.read_cycle >= RESULT_READY) result_waits = 1'b1;
      end
      foreach (by_htid[h]) begin
        op_t o;
        o = ops[by_htid[h]];
        if (o.step == S_OLD_DONE && !o.poison && !o.written) old_waits = 1'b1;
      end
      if (result_waits && old_waits) result_first++;
      writer = by_htid.exists(int'(buf_wr_htid)) ? by_htid[int'(buf_wr_htid)] : -1;
      if (result_waits && buf_wr_valid && buf_wr_ready && writer >= 0
          && ops[writer].step == S_OLD_DONE) begin
        fail($sformatf("old line of HTID %0d written ahead of a waiting result", buf_wr_htid));
      end
    end

    // buffer writes: a run's result under the operand mask, or an old-value line
    if (buf_wr_valid && buf_wr_ready) begin
      int                    id;
      logic [LINE_BYTES-1:0] want_strb;
      id = by_htid.exists(int'(buf_wr_htid)) ? by_htid[int'(buf_wr_htid)] : -1;
      if (id >= 0 && ops[id].step == S_ALU && !ops[id].written) begin
        if (result_order[0] != id) begin
          fail($sformatf("result for HTID %0d written ahead of an older run", buf_wr_htid));
        end
        want_strb = operand_mask(ops[id]);
        if (buf_wr_strb !== want_strb) begin
          fail($sformatf(
               "result for HTID %0d written with strobes %h, expected %h",
               buf_wr_htid,
               buf_wr_strb,
               want_strb
               ));
        end
        foreach (result_order[i]) begin
          if (result_order[i] == id) begin
            result_order.delete(i);
            break;
          end
        end
        ops[id].written = 1'b1;
        ops[id].due     = cycle + 1;
      end else if (id >= 0 && ops[id].step == S_OLD_DONE && !ops[id].poison && !ops[id].written)
          begin
        ops[id].written = 1'b1;
        ops[id].due     = cycle + 1;
      end else begin
        fail($sformatf("buffer write to HTID %0d, which expects none", buf_wr_htid));
      end
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (buf_wr_strb[b]) buffer[int'(buf_wr_htid)][8*b+:8] = buf_wr_data[8*b+:8];
      end
    end

    // old-value write or release alone
    if (old_valid && old_ready) begin
      ops[old_cur].old_cycle = cycle;
      enter(old_cur, S_OLD_DONE, cycle);
      slots_min--;
      old_cur = -1;
    end

    // tracker steps that follow the memory port
    foreach (by_htid[h]) begin
      if (ops[by_htid[h]].step == S_MEMORY && ops[by_htid[h]].due <= cycle) begin
        enter(by_htid[h], S_OLD, cycle + 1);
      end
    end
  endtask

  task automatic sample ();
    if (!rst_n) begin
      check_reset_outputs();
      return;
    end
    check_known();

    // A slot is held from its reservation and free again in the cycle of its old_done at the
    // latest, or from its old handshake at the earliest.
    if (slots_max - int'(old_done_valid) < ATOMIC_SLOTS && slot_ready !== 1'b1) begin
      fail("slot_ready low with a slot free");
    end
    if (slots_min >= ATOMIC_SLOTS && slot_ready !== 1'b0) begin
      fail("slot_ready high with every slot held");
    end
    if (slots_min >= ATOMIC_SLOTS) full_slots++;
    if (slot_valid && !slot_ready) slot_waits++;

    check_events();
    check_handshakes();
    released = 1'b0;
  endtask

  always @(posedge clk) cycle++;

  always @(negedge clk) begin
    drive();
    #SAMPLE_DELAY;
    sample ();
  end

  // RESET
  // The trackers are reset with the unit, so every atomic in flight is lost. The data buffer
  // is a RAM and keeps its lines.
  task automatic drop_all();
    foreach (by_htid[h]) begin
      ops[by_htid[h]].step = S_DROPPED;
      dropped++;
    end
    by_htid.delete();
    read_order.delete();
    result_order.delete();
    slots_min   = 0;
    slots_max   = 0;
    slot_cur    = -1;
    run_cur     = -1;
    old_cur     = -1;
    read_return = 1'b0;
  endtask

  // Reset is asserted and released just after a rising edge, so that the requests queued
  // meanwhile meet the first cycle after reset.
  task automatic pulse_reset(int cycles, int first_ops);
    @(posedge clk);
    #1 rst_n = 1'b0;
    resets++;
    drop_all();
    repeat (cycles) @(posedge clk);
    for (int i = 0; i < first_ops; i++) void'(add_random_op());
    #1 rst_n = 1'b1;
    released = 1'b1;
  endtask

  task automatic wait_idle(int limit, string phase);
    int waited;
    waited = 0;
    while (live_ops() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (live_ops() != 0) fail($sformatf("%s: %0d atomics still open", phase, live_ops()));
    repeat (4) @(posedge clk);
  endtask

  task automatic run_traffic(int count, int concurrency);
    for (int i = 0; i < count; i++) begin
      while (live_ops() >= concurrency) @(posedge clk);
      void'(add_random_op());
      if (chance(30)) @(posedge clk);
    end
  endtask

  // PHASES
  // Nine atomics ask for slots and hold their operands back: eight get slots, the ninth waits
  // until one of them has released its slot.
  task automatic test_slot_limit();
    int ids[$];
    int waits;
    for (int i = 0; i <= ATOMIC_SLOTS; i++) begin
      ids.push_back(add_random_op());
      ops[ids[i]].hold = 1'b1;
      repeat (2) @(posedge clk);
    end
    repeat (40) @(posedge clk);
    waits = 0;
    foreach (ids[i]) if (ops[ids[i]].step == S_OPERAND) waits++;
    if (waits != ATOMIC_SLOTS)
      fail($sformatf("%0d atomics hold slots, expected %0d", waits, ATOMIC_SLOTS));
    if (ops[ids[ATOMIC_SLOTS]].step != S_SLOT) fail("a ninth atomic got a slot");
    if (slot_ready !== 1'b0) fail("slot_ready high with every slot held");
    ops[ids[3]].hold = 1'b0;
    while (ops[ids[3]].step != S_FINISHED && ops[ids[3]].step != S_DROPPED) @(posedge clk);
    repeat (4) @(posedge clk);
    if (ops[ids[ATOMIC_SLOTS]].step == S_SLOT) fail("the ninth atomic did not take the freed slot");
    foreach (ids[i]) ops[ids[i]].hold = 1'b0;
    wait_idle(2000, "slot limit");
  endtask

  // Every opcode and size in turn, each several times, with the unit otherwise quiet.
  task automatic test_sweep();
    for (int op = 0; op < OPS; op++) begin
      for (int size = 0; size < SIZES; size++) begin
        for (int i = 0; i < 6; i++) begin
          void'(add_op(rb_atomic_op_e'(op), size, 1'b0, 1'b0));
          if (i % 2 == 1) wait_idle(500, "sweep");
        end
      end
    end
    wait_idle(500, "sweep");
  endtask

  // The write port is refused long enough for the runs to back up behind the result queue.
  task automatic test_write_stall();
    int stall_peak;
    runs_peak = 0;
    wr_pct    = 0;
    for (int i = 0; i < ATOMIC_SLOTS; i++) void'(add_op(AOP_ADD, 3, 1'b0, 1'b0));
    repeat (300) @(posedge clk);
    stall_peak = runs_peak;
    wr_pct = 60;
    wait_idle(3000, "write stall");
    if (stall_peak != RUNS_IN_FLIGHT) begin
      fail($sformatf(
           "%0d runs taken behind a stalled write port, expected %0d", stall_peak, RUNS_IN_FLIGHT));
    end
  endtask

  // MAIN
  initial begin
    cycle           = 0;
    errors          = 0;
    rd_pct          = 100;
    wr_pct          = 100;
    poison_pct      = 0;
    operand_gap_max = 12;
    memory_gap_max  = 20;
    released        = 1'b0;
    finished        = 0;
    releases        = 0;
    cas_swapped     = 0;
    cas_kept        = 0;
    dropped         = 0;
    resets          = 0;
    first_slots     = 0;
    slot_waits      = 0;
    full_slots      = 0;
    runs_peak       = 0;
    result_first    = 0;
    foreach (finished_by_kind[op, size]) finished_by_kind[op][size] = 0;
    drop_all();

    // first access in the first cycle after reset
    pulse_reset(3, 1);
    wait_idle(500, "first access");

    test_slot_limit();
    test_sweep();

    // random traffic, first without and then with backpressure and failed memory reads
    run_traffic(400, 6);
    wait_idle(2000, "random traffic");
    rd_pct     = 50;
    wr_pct     = 50;
    poison_pct = 10;
    run_traffic(1500, 12);
    wait_idle(4000, "random traffic under backpressure");
    operand_gap_max = 2;
    memory_gap_max  = 3;
    run_traffic(1500, 16);
    wait_idle(4000, "short gaps");

    // reset twice in mid-operation, each time with traffic from the first cycle after it
    operand_gap_max = 12;
    memory_gap_max  = 20;
    run_traffic(200, 12);
    while (result_order.size() < 2) @(posedge clk);
    pulse_reset(2, 3);
    run_traffic(200, 12);
    repeat ($urandom_range(5, 20)) @(posedge clk);
    pulse_reset(1, 2);
    run_traffic(300, 12);
    wait_idle(4000, "traffic after reset");

    rd_pct = 100;
    test_write_stall();

    // activity floor, so that a quiet run cannot pass
    for (int op = 0; op < OPS; op++) begin
      for (int size = 0; size < SIZES; size++) begin
        rb_atomic_op_e kind;
        kind = rb_atomic_op_e'(op);
        if (finished_by_kind[op][size] < 30) begin
          fail($sformatf(
               "only %0d atomics of %s size %0d finished",
               finished_by_kind[op][size],
               kind.name(),
               size
               ));
        end
      end
    end
    if (releases < 100 || cas_swapped < 100 || cas_kept < 100) begin
      fail($sformatf(
           "%0d releases alone, %0d CAS swapped, %0d CAS kept", releases, cas_swapped, cas_kept));
    end
    if (result_first < 100) begin
      fail($sformatf(
           "a result and an old-value line waited together in only %0d cycles", result_first));
    end
    if (dropped < 10 || first_slots != resets || full_slots < 100 || slot_waits < 100) begin
      fail($sformatf(
           "%0d dropped at %0d resets, %0d first-cycle slots, %0d full, %0d waits",
           dropped,
           resets,
           first_slots,
           full_slots,
           slot_waits
           ));
    end
    if (errors != 0) $fatal(1, "FAIL tb_rb_atomic: %0d errors", errors);
    $display("PASS tb_rb_atomic: %0d atomics finished, %0d of them releases alone, %0d cycles",
             finished, releases, cycle);
    $display("PASS %0d CAS swapped and %0d kept, %0d lost to %0d resets", cas_swapped, cas_kept,
             dropped, resets);
    $display("PASS %0d cycles with every slot held, %0d runs in flight at most", full_slots,
             runs_peak);
    $display("PASS %0d cycles with a result and an old-value line both waiting", result_first);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $fatal(1, "FAIL tb_rb_atomic: cycle watchdog after %0d cycles", CYCLE_LIMIT);
  end

endmodule
