// I/O port test against the I/O ports, Errors and Reset sections of the interface specification.
`timescale 1ns / 1ps

module tb_rb_io_port;
  import rb_pkg::*;

  localparam int PORT = 2;
  localparam int IO_SLOTS = 128;
  localparam logic [SLICE_W-1:0] SLICE = 4'h5;
  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG = 5000;  // cycles without a handshake while work is outstanding
  localparam int PAGE = 4096;
  localparam int BUS_BYTES = 64;

  localparam logic [1:0] FIXED = 2'b00;
  localparam logic [1:0] INCR = 2'b01;
  localparam logic [1:0] WRAP = 2'b10;
  localparam logic [1:0] RESERVED = 2'b11;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // refusal reasons as the Errors section numbers them
  localparam int REASON_TYPE = 1;
  localparam int REASON_PAGE = 2;
  localparam int REASON_SIZE = 3;
  localparam int REASON_WRAP = 4;
  localparam int REASON_SLICE = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic open = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // DUT SIGNALS
  logic                     awvalid = 1'b0;
  logic                     awready;
  logic    [   IO_ID_W-1:0] awid = '0;
  logic    [AXI_ADDR_W-1:0] awaddr = '0;
  logic    [           7:0] awlen = '0;
  logic    [           2:0] awsize = '0;
  logic    [           1:0] awburst = '0;
  logic                     awlock = 1'b0;
  logic    [ IO_USER_W-1:0] awuser = '0;
  logic                     wvalid = 1'b0;
  logic                     wready;
  logic    [AXI_DATA_W-1:0] wdata = '0;
  logic    [AXI_STRB_W-1:0] wstrb = '0;
  logic                     wlast = 1'b0;
  logic                     bvalid;
  logic                     bready = 1'b0;
  logic    [   IO_ID_W-1:0] bid;
  logic    [           1:0] bresp;
  logic                     arvalid = 1'b0;
  logic                     arready;
  logic    [   IO_ID_W-1:0] arid = '0;
  logic    [AXI_ADDR_W-1:0] araddr = '0;
  logic    [           7:0] arlen = '0;
  logic    [           2:0] arsize = '0;
  logic    [           1:0] arburst = '0;
  logic                     arlock = 1'b0;
  logic                     rvalid;
  logic                     rready = 1'b0;
  logic    [   IO_ID_W-1:0] rid;
  logic    [AXI_DATA_W-1:0] rdata;
  logic    [           1:0] rresp;
  logic                     rlast;
  logic                     req_valid;
  logic                     req_next;
  rb_req_t                  req;
  logic                     req_ready = 1'b0;
  logic                     write_cmd_valid = 1'b0;
  logic                     write_cmd_ready;
  logic    [     TXN_W-1:0] write_cmd_slot = '0;
  logic    [    HTID_W-1:0] write_cmd_htid = '0;
  logic                     buf_wr_valid;
  logic                     buf_wr_ready = 1'b0;
  logic    [    HTID_W-1:0] buf_wr_htid;
  logic    [LINE_BYTES-1:0] buf_wr_strb;
  logic    [ LINE_BITS-1:0] buf_wr_data;
  logic                     read_cmd_valid = 1'b0;
  logic                     read_cmd_ready;
  logic    [     TXN_W-1:0] read_cmd_slot = '0;
  logic    [    HTID_W-1:0] read_cmd_htid = '0;
  logic                     read_cmd_err = 1'b0;
  logic                     buf_rd_valid;
  logic                     buf_rd_ready = 1'b0;
  logic    [    HTID_W-1:0] buf_rd_htid;
  logic    [ LINE_BITS-1:0] buf_rd_data = 'x;
  logic                     wdone_valid = 1'b0;
  logic    [     TXN_W-1:0] wdone_slot = '0;
  logic                     err_valid;
  rb_err_t                  err;

  rb_io_port #(
      .PORT    (PORT),
      .IO_SLOTS(IO_SLOTS)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .slice_id_i       (SLICE),
      .open_i           (open),
      .awvalid_i        (awvalid),
      .awready_o        (awready),
      .awid_i           (awid),
      .awaddr_i         (awaddr),
      .awlen_i          (awlen),
      .awsize_i         (awsize),
      .awburst_i        (awburst),
      .awlock_i         (awlock),
      .awuser_i         (awuser),
      .wvalid_i         (wvalid),
      .wready_o         (wready),
      .wdata_i          (wdata),
      .wstrb_i          (wstrb),
      .wlast_i          (wlast),
      .bvalid_o         (bvalid),
      .bready_i         (bready),
      .bid_o            (bid),
      .bresp_o          (bresp),
      .arvalid_i        (arvalid),
      .arready_o        (arready),
      .arid_i           (arid),
      .araddr_i         (araddr),
      .arlen_i          (arlen),
      .arsize_i         (arsize),
      .arburst_i        (arburst),
      .arlock_i         (arlock),
      .rvalid_o         (rvalid),
      .rready_i         (rready),
      .rid_o            (rid),
      .rdata_o          (rdata),
      .rresp_o          (rresp),
      .rlast_o          (rlast),
      .req_valid_o      (req_valid),
      .req_next_o       (req_next),
      .req_o            (req),
      .req_ready_i      (req_ready),
      .wdata_cmd_valid_i(write_cmd_valid),
      .wdata_cmd_ready_o(write_cmd_ready),
      .wdata_cmd_slot_i (write_cmd_slot),
      .wdata_cmd_htid_i (write_cmd_htid),
      .buf_wr_valid_o   (buf_wr_valid),
      .buf_wr_ready_i   (buf_wr_ready),
      .buf_wr_htid_o    (buf_wr_htid),
      .buf_wr_strb_o    (buf_wr_strb),
      .buf_wr_data_o    (buf_wr_data),
      .rdata_cmd_valid_i(read_cmd_valid),
      .rdata_cmd_ready_o(read_cmd_ready),
      .rdata_cmd_slot_i (read_cmd_slot),
      .rdata_cmd_htid_i (read_cmd_htid),
      .rdata_cmd_err_i  (read_cmd_err),
      .buf_rd_valid_o   (buf_rd_valid),
      .buf_rd_ready_i   (buf_rd_ready),
      .buf_rd_htid_o    (buf_rd_htid),
      .buf_rd_data_i    (buf_rd_data),
      .wdone_valid_i    (wdone_valid),
      .wdone_slot_i     (wdone_slot),
      .err_valid_o      (err_valid),
      .err_o            (err)
  );

  // REFERENCE RECORDS
  typedef class Record;

  class Burst;
    bit write;
    bit [7:0] id;
    bit [47:0] addr;
    int len;
    int size;
    bit [1:0] kind;
    bit lock;
    bit stash;  // AWUSER.STASH
    int target;  // AWUSER.TARGET
    int reason;
    bit [47:0] beat_addr[];
    bit [63:0] beat_lanes[];
    bit [511:0] wdata[];
    bit [63:0] wstrb[];
    int beat_line[];  // index into lines
    bit [LINE_W-1:0] lines[$];  // request order
    int beats_done;
    bit [63:0] mask[];  // write lines, per index of lines
    bit [511:0] data[];
    int requests;  // expected write requests
    Record records[$];  // requests seen, in order
    longint done_cycle = -1;  // last R beat or B
  endclass

  class Record;
    bit                      read;
    int                      stash_tgt;
    bit         [LINE_W-1:0] line;
    int                      slot;
    rb_req_op_e              op;
    bit         [     511:0] data;  // read data the home supplies
    bit                      err;
    bit                      cmd_sent;
    bit                      delivered;
    bit                      matched;  // write checked against its burst
    bit         [      63:0] exp_mask;
    bit         [     511:0] exp_data;
    bit                      copied;
    bit         [      63:0] copy_strb;
    bit         [     511:0] copy_data;
    bit                      wdone_sent;
    longint                  wdone_cycle;
  endclass

  class Timed;
    Record  record;
    longint due;
  endclass

  // TEST STATE
  longint cycle = 0;
  longint last_progress = 0;
  int errors = 0;
  int checks = 0;

  Burst aw_queue[$];  // to be sent on AW
  Burst w_queue[$];  // W beats to send, in AW order
  int w_beat = 0;
  Burst ar_queue[$];
  Burst w_open[$];  // accepted, W beats still due
  Burst writes_out[$];  // accepted, no B yet
  Burst reads_out[$];  // accepted, R not complete
  Burst read_lines_burst[$];  // expected ReadOnce, burst and line index
  int read_lines_index[$];
  Burst write_lines_burst[$];
  int write_lines_index[$];
  Record write_seen[$];  // write requests not yet matched
  Burst err_writes[$];
  Burst err_reads[$];
  Record slot_record[IO_SLOTS];
  Record htid_record[HTIDS];
  bit [511:0] buffer[HTIDS];
  Timed read_home[$];
  Timed write_home[$];
  Timed wdone_home[$];
  Record read_cmd_record;
  Record write_cmd_record;
  bit return_pending = 1'b0;
  bit [511:0] return_data;
  bit b_seen = 1'b0;
  bit r_open = 1'b0;  // an R burst has sent some of its beats
  bit [7:0] r_open_id;
  int late_delay[bit [LINE_W-1:0]];  // home answers for these lines come late
  bit aw_fire = 1'b0;  // handshakes seen at the last falling edge
  bit w_fire = 1'b0;
  bit ar_fire = 1'b0;
  bit read_cmd_fire = 1'b0;
  bit write_cmd_fire = 1'b0;

  // traffic settings
  int req_ready_percent = 70;
  int master_ready_percent = 70;
  int master_valid_percent = 70;
  int buf_ready_percent = 70;
  int home_delay_min = 0;
  int home_delay_max = 60;
  int err_percent = 10;
  longint stall_until = 0;
  int requests_seen = 0;
  longint first_request_cycle = 0;
  longint last_request_cycle = 0;
  int r_beats_seen = 0;
  longint first_r_cycle = 0;
  longint last_r_cycle = 0;

  // cover points, each of which must be reached
  int cover_refused[2][6];  // read, write by reason
  int cover_revisit[2];
  int cover_empty_line = 0;
  int cover_bad_line = 0;
  int cover_full = 0;
  int cover_partial = 0;
  int cover_narrow = 0;
  int cover_slots_out = 0;
  int cover_request_wait = 0;
  int cover_request_next = 0;  // a request taken with a second one behind it
  bit req_next_seen = 1'b0;  // req_next and the request handshake at the last sample
  bit req_taken_seen = 1'b0;
  int cover_lock = 0;
  int cover_stash_full = 0;
  int cover_stash_partial = 0;
  int cover_bad_stash = 0;
  int cover_refused_bad_target = 0;  // refused stash burst whose target is also bad
  int cover_plain_with_target = 0;  // STASH clear, TARGET not zero
  int cover_stash_lines[2];  // stash bursts of one line, of more than one
  int cover_stash_revisit = 0;  // stash wrap that visits its first line twice

  function automatic void fail(string text);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, text);
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  // REFERENCE MODEL
  // Refusal reasons in the order the I/O ports section lists them.
  function automatic int reason_of(Burst b);
    int bytes;
    int start;
    if (b.kind == FIXED || b.kind == RESERVED) return REASON_TYPE;
    if (b.size > 6) return REASON_SIZE;
    bytes = 1 << b.size;
    if (b.kind == WRAP && (!(b.len + 1 inside {2, 4, 8, 16}) || (b.addr % bytes) != 0)) begin
      return REASON_WRAP;
    end
    start = int'(b.addr % PAGE) / bytes * bytes;
    if (b.kind == INCR && start + (b.len + 1) * bytes > PAGE) return REASON_PAGE;
    if (b.addr[15:12] != SLICE) return REASON_SLICE;
    return 0;
  endfunction

  // A write stash needs a good burst and a target of the build. A good stash
  // burst to any other target is written plainly and logged once.
  function automatic bit stashes(Burst b);
    return b.write && b.reason == 0 && b.stash && b.target < AGENTS;
  endfunction

  function automatic bit bad_stash(Burst b);
    return b.write && b.reason == 0 && b.stash && b.target >= AGENTS;
  endfunction

  function automatic bit [LINE_W-1:0] line_of_pa(bit [47:0] pa);
    return {pa[47:16], pa[11:6]};
  endfunction

  // Beat addresses and byte lanes as the AXI specification defines them,
  // and the lines in request order: reads by first beat, writes by last beat.
  function automatic void plan(Burst b);
    int bytes = 1 << b.size;
    int beats = b.len + 1;
    longint start = b.addr;
    longint aligned = start / bytes * bytes;
    longint boundary = start / (bytes * beats) * (bytes * beats);
    longint address = start;
    int first_touch[bit [LINE_W-1:0]];
    int last_touch[bit [LINE_W-1:0]];
    bit [LINE_W-1:0] order[$];
    b.beat_addr  = new[beats];
    b.beat_lanes = new[beats];
    b.beat_line  = new[beats];
    for (int n = 0; n < beats; n++) begin
      int lower;
      int upper;
      bit [LINE_W-1:0] line;
      b.beat_addr[n] = address;
      lower = int'(address % BUS_BYTES);
      upper = (n == 0) ? int'(aligned % BUS_BYTES) + bytes - 1 : lower + bytes - 1;
      b.beat_lanes[n] = '0;
      for (int lane = lower; lane <= upper; lane++) b.beat_lanes[n][lane] = 1'b1;
      line = line_of_pa(address);
      if (!first_touch.exists(line)) first_touch[line] = n;
      last_touch[line] = n;
      address = address / bytes * bytes + bytes;
      if (b.kind == WRAP && address == boundary + bytes * beats) address = boundary;
    end
    order = {};
    for (int n = 0; n < beats; n++) begin
      bit [LINE_W-1:0] line = line_of_pa(b.beat_addr[n]);
      if (b.write ? (last_touch[line] == n) : (first_touch[line] == n)) order.push_back(line);
    end
    b.lines = order;
    for (int n = 0; n < beats; n++) begin
      for (int k = 0; k < b.lines.size(); k++) begin
        if (b.lines[k] == line_of_pa(b.beat_addr[n])) b.beat_line[n] = k;
      end
    end
    b.mask = new[b.lines.size()];
    b.data = new[b.lines.size()];
    foreach (b.mask[k]) begin
      b.mask[k] = '0;
      b.data[k] = '0;
    end
  endfunction

  // STIMULUS
  function automatic bit [47:0] random_pa(bit [3:0] slice);
    bit [47:0] pa;
    pa = {$urandom, $urandom};
    pa[47:16] = 32'h0001_2340 + ($urandom % 4);  // few pages, so lines repeat
    pa[15:12] = slice;
    return pa;
  endfunction

  // AWUSER: a third of the bursts stash, one in eight of those to a target
  // beyond the build. TARGET is random whether or not STASH is set.
  int stash_percent = 33;

  function automatic void random_user(Burst b);
    b.stash = ($urandom % 100 < stash_percent);
    if ($urandom % 8 == 0) b.target = AGENTS + int'($urandom % ((1 << STASH_TGT_W) - AGENTS));
    else b.target = int'($urandom % AGENTS);
  endfunction

  function automatic Burst good_burst(bit write);
    Burst b = new();
    int   bytes;
    int   room;
    int   pick;
    b.write = write;
    b.id = ($urandom % 8 == 0) ? 8'($urandom) : 8'($urandom % 4);
    b.lock = ($urandom % 8 == 0);
    random_user(b);
    b.size = ($urandom % 5 < 2) ? 6 : int'($urandom % 6);
    bytes = 1 << b.size;
    b.addr = random_pa(SLICE);
    if ($urandom % 3 == 0) begin
      b.kind = WRAP;
      b.len  = (1 << ($urandom % 4 + 1)) - 1;
      b.addr = b.addr / bytes * bytes;
    end else begin
      b.kind = INCR;
      if ($urandom % 3 != 0) b.addr = b.addr / bytes * bytes;
      room = (PAGE - int'(b.addr % PAGE) / bytes * bytes) / bytes;
      pick = $urandom % 10;
      b.len = (pick < 5) ? int'($urandom % 4) : (pick < 8) ? int'($urandom % 16) :
              int'($urandom % 256);
      if (b.len > room - 1) b.len = room - 1;
    end
    return b;
  endfunction

  function automatic Burst refused_burst(bit write, int reason);
    Burst b = good_burst(write);
    int   bytes;
    case (reason)
      REASON_TYPE: b.kind = ($urandom % 2) ? FIXED : RESERVED;
      REASON_PAGE: begin
        b.kind = INCR;
        b.size = $urandom % 7;
        bytes = 1 << b.size;
        b.addr[11:0] = 12'(PAGE - bytes * int'($urandom % 4 + 1));
        b.len = 4 + $urandom % 8;
      end
      REASON_SIZE: b.size = 7;
      REASON_WRAP: begin
        b.kind = WRAP;
        if ($urandom % 2) begin
          b.len = 2 + 3 * int'($urandom % 4);
        end else begin
          b.size = 1 + $urandom % 6;
          b.len = 3;
          b.addr[0] = 1'b1;
        end
      end
      default: b.addr[15:12] = SLICE + 4'd1 + 4'($urandom % 15);
    endcase
    return b;
  endfunction

  function automatic void fill_write(Burst b);
    int beats = b.len + 1;
    int mode = $urandom % 10;
    b.wdata = new[beats];
    b.wstrb = new[beats];
    for (int n = 0; n < beats; n++) begin
      for (int w = 0; w < 16; w++) b.wdata[n][w*32+:32] = $urandom;
      if (b.reason != 0) begin
        b.wstrb[n] = {$urandom, $urandom};
      end else if (mode < 6) begin
        b.wstrb[n] = b.beat_lanes[n];
      end else if (mode < 9) begin
        b.wstrb[n] = {$urandom, $urandom} & b.beat_lanes[n];
      end else begin
        b.wstrb[n] = '0;
      end
    end
  endfunction

  function automatic void queue_burst(Burst b);
    b.reason = reason_of(b);
    if (b.reason == 0) plan(b);
    if (b.write) begin
      if (b.reason != 0) begin
        b.beat_lanes = new[b.len + 1];
      end
      fill_write(b);
      aw_queue.push_back(b);
      w_queue.push_back(b);
    end else begin
      ar_queue.push_back(b);
    end
  endfunction

  function automatic void queue_random(int count, int refused_percent);
    for (int i = 0; i < count; i++) begin
      bit write = $urandom % 2;
      if ($urandom % 100 < refused_percent) queue_burst(refused_burst(write, 1 + $urandom % 5));
      else queue_burst(good_burst(write));
    end
  endfunction

  // Directed bursts: Number_Bytes 8, 16 beats, a wrap container of two lines
  // that starts inside its first line, so that line is visited twice.
  function automatic Burst wrap_burst(bit write, int offset);
    Burst b = new();
    b.write = write;
    b.id = 8'h40;
    b.size = 3;
    b.len = 15;
    b.kind = WRAP;
    b.addr = random_pa(SLICE);
    b.addr[6:0] = 7'(offset);
    return b;
  endfunction

  function automatic Burst stream_burst(bit write);
    Burst b = new();
    b.write = write;
    b.id = 8'h77;
    b.size = 6;
    b.len = 63;
    b.kind = INCR;
    b.addr = random_pa(SLICE);
    b.addr[11:0] = '0;
    return b;
  endfunction

  // One full line at PA, strobed whole when written
  function automatic Burst line_burst(bit write, bit [7:0] id, bit [47:0] pa);
    Burst b = new();
    b.write = write;
    b.id = id;
    b.size = 6;
    b.len = 0;
    b.kind = INCR;
    b.addr = pa;
    b.addr[5:0] = '0;
    queue_burst(b);
    if (write) b.wstrb[0] = '1;
    return b;
  endfunction

  function automatic bit idle();
    return aw_queue.size() == 0 && w_queue.size() == 0 && ar_queue.size() == 0 &&
           writes_out.size() == 0 && reads_out.size() == 0 && write_seen.size() == 0 &&
           read_lines_burst.size() == 0 && write_lines_burst.size() == 0 &&
           read_home.size() == 0 && write_home.size() == 0 && wdone_home.size() == 0 &&
           err_writes.size() == 0 && err_reads.size() == 0 && read_cmd_record == null &&
           write_cmd_record == null;
  endfunction

  function automatic void forget_all();
    aw_queue = {};
    w_queue = {};
    w_beat = 0;
    ar_queue = {};
    w_open = {};
    writes_out = {};
    reads_out = {};
    read_lines_burst = {};
    read_lines_index = {};
    write_lines_burst = {};
    write_lines_index = {};
    write_seen = {};
    err_writes = {};
    err_reads = {};
    foreach (slot_record[s]) slot_record[s] = null;
    foreach (htid_record[h]) htid_record[h] = null;
    read_home = {};
    write_home = {};
    wdone_home = {};
    read_cmd_record = null;
    write_cmd_record = null;
    return_pending = 1'b0;
    b_seen = 1'b0;
    r_open = 1'b0;
  endfunction

  function automatic int free_htid();
    int start = $urandom % HTIDS;
    for (int i = 0; i < HTIDS; i++) begin
      int h = (start + i) % HTIDS;
      if (htid_record[h] == null) return h;
    end
    return -1;
  endfunction

  function automatic int pick_due(ref Timed list[$]);
    int ready[$];
    foreach (list[i]) if (list[i].due <= cycle) ready.push_back(i);
    if (ready.size() == 0) return -1;
    return ready[$urandom%ready.size()];
  endfunction

  function automatic Timed timed(Record record, int delay);
    Timed t = new();
    t.record = record;
    t.due = cycle + delay;
    return t;
  endfunction

  // WRITE REQUEST MATCHING
  function automatic void check_copy(Record r);
    check(r.copy_strb == r.exp_mask, $sformatf(
          "slot %0d line %h copied strobes %h, expected %h", r.slot, r.line, r.copy_strb, r.exp_mask
          ));
    for (int k = 0; k < 64; k++) begin
      if (r.exp_mask[k] && r.copy_data[k*8+:8] != r.exp_data[k*8+:8]) begin
        fail($sformatf(
             "slot %0d line %h byte %0d copied %h, expected %h",
             r.slot,
             r.line,
             k,
             r.copy_data[k*8+:8],
             r.exp_data[k*8+:8]
             ));
        break;
      end
    end
  endfunction

  function automatic void match_writes();
    while (write_seen.size() != 0 && write_lines_burst.size() != 0) begin
      Record r = write_seen.pop_front();
      Burst b = write_lines_burst.pop_front();
      int k = write_lines_index.pop_front();
      check(r.line == b.lines[k], $sformatf("write request line %h, expected %h", r.line, b.lines[k]
            ));
      if (stashes(b)) begin
        check(r.op == ((b.mask[k] == '1) ? REQ_WRITE_UNIQUE_FULL_STASH :
                                          REQ_WRITE_UNIQUE_PTL_STASH), $sformatf(
              "stash write request op %s for line %h with mask %h", r.op.name(), r.line, b.mask[k]
              ));
        check(r.stash_tgt == b.target, $sformatf(
              "stash write of line %h to target %0d, expected %0d", r.line, r.stash_tgt, b.target));
        if (b.mask[k] == '1) cover_stash_full++;
        else cover_stash_partial++;
      end else begin
        check(r.op == ((b.mask[k] == '1) ? REQ_WRITE_UNIQUE_FULL : REQ_WRITE_UNIQUE_PTL), $sformatf(
              "write request op %s for line %h with mask %h", r.op.name(), r.line, b.mask[k]));
        check(r.stash_tgt == 0, $sformatf(
              "plain write of line %h with stash target %0d", r.line, r.stash_tgt));
      end
      r.matched  = 1'b1;
      r.exp_mask = b.mask[k];
      r.exp_data = b.data[k];
      b.records.push_back(r);
      if (r.copied) check_copy(r);
    end
  endfunction

  // MONITORS AND MODELS
  // Sampled at the falling edge; a handshake seen here completes at the next
  // rising edge, and new values are driven just after that edge.
  task automatic sample ();
    aw_fire   = awvalid && awready;
    w_fire    = wvalid && wready;
    ar_fire   = arvalid && arready;
    read_cmd_fire = read_cmd_valid && read_cmd_ready;
    write_cmd_fire = write_cmd_valid && write_cmd_ready;
    // reset outputs
    if (!rst_n) begin
      check(!awready && !wready && !arready, "READY high in reset");
      check(!bvalid && !rvalid && !req_valid && !buf_wr_valid && !buf_rd_valid && !err_valid,
            "valid output high in reset");
      req_next_seen = 1'b0;
      return;
    end
    if (!open) check(!awready && !wready && !arready, "READY high before open");

    // error log
    // Writes log in AW order, refusals and bad stash targets alike.
    if (err_valid && err.code == ERR_BAD_STASH) begin
      Burst b;
      check(err.info[26:25] == '0 && err.info[7:2] == '0, "unused bad-stash INFO bits set");
      check(err.info[27] && err.info[1:0] == 2'(PORT), $sformatf(
            "bad-stash INFO %h without the I/O bit or port %0d", err.info, PORT));
      if (err_writes.size() == 0 || !bad_stash(err_writes[0])) begin
        fail($sformatf("unexpected bad-stash log INFO %h", err.info));
      end else begin
        b = err_writes.pop_front();
        check(err.info[24:16] == 9'(b.target) && err.info[15:8] == b.id, $sformatf(
              "bad-stash INFO %h, expected target %0d id %h", err.info, b.target, b.id));
      end
    end else if (err_valid) begin
      Burst b;
      check(err.code == ERR_IO, $sformatf("error code %s", err.code.name()));
      check(err.info[27:17] == '0 && err.info[7:5] == '0, "unused INFO bits set");
      check(err.info[1:0] == 2'(PORT), "INFO port");
      if (err.info[16] ? err_writes.size() == 0 || err_writes[0].reason == 0 :
          err_reads.size() == 0) begin
        fail($sformatf("unexpected I/O error INFO %h", err.info));
      end else begin
        b = err.info[16] ? err_writes.pop_front() : err_reads.pop_front();
        check(err.info[4:2] == 3'(b.reason) && err.info[15:8] == b.id, $sformatf(
              "INFO %h, expected reason %0d id %h", err.info, b.reason, b.id));
      end
    end

    // cover points
    if (u_dut.u_slot_pool.pick_valid_q == 1'b0) cover_slots_out++;
    if (req_valid && !req_ready) cover_request_wait++;
    if (req_valid && req_ready && req_next) cover_request_next++;
    if (aw_fire || ar_fire) begin
      Burst b = aw_fire ? aw_queue[0] : ar_queue[0];
      cover_refused[aw_fire][b.reason]++;
      if (ar_fire && aw_fire) cover_refused[0][ar_queue[0].reason]++;
      if (b.lock) cover_lock++;
    end

    // AW
    if (awvalid && awready) begin
      Burst b = aw_queue.pop_front();
      last_progress = cycle;
      if (b.reason == 0 && b.kind == WRAP && (b.len + 1) << b.size > 64 && b.addr % 64 != 0) begin
        cover_revisit[1]++;
        if (stashes(b)) cover_stash_revisit++;
      end
      if (stashes(b)) cover_stash_lines[b.lines.size() > 1]++;
      w_open.push_back(b);
      writes_out.push_back(b);
      if (b.reason != 0 || bad_stash(b)) err_writes.push_back(b);
      if (bad_stash(b)) cover_bad_stash++;
      if (b.reason != 0 && b.stash && b.target >= AGENTS) cover_refused_bad_target++;
      if (b.reason == 0 && !b.stash && b.target != 0) cover_plain_with_target++;
    end

    // W
    if (wvalid && wready) begin
      Burst b;
      last_progress = cycle;
      if (w_open.size() == 0) begin
        fail("W beat taken before its AW");
      end else begin
        b = w_open[0];
        if (b.reason == 0) begin
          int k = b.beat_line[b.beats_done];
          bit [63:0] strobes = wstrb & b.beat_lanes[b.beats_done];
          for (int lane = 0; lane < 64; lane++) begin
            if (strobes[lane]) b.data[k][lane*8+:8] = wdata[lane*8+:8];
          end
          b.mask[k] |= strobes;
        end
        b.beats_done++;
        if (b.beats_done == b.len + 1) begin
          void'(w_open.pop_front());
          b.requests = 0;
          if (b.reason == 0) begin
            if (b.size < 6) cover_narrow++;
            foreach (b.lines[k]) begin
              if (b.mask[k] == '0) cover_empty_line++;
              else if (b.mask[k] == '1) cover_full++;
              else cover_partial++;
              if (b.mask[k] != '0) begin
                write_lines_burst.push_back(b);
                write_lines_index.push_back(k);
                b.requests++;
              end
            end
          end
        end
      end
    end

    // AR
    if (arvalid && arready) begin
      Burst b = ar_queue.pop_front();
      last_progress = cycle;
      if (b.reason == 0 && b.kind == WRAP && (b.len + 1) << b.size > 64 && b.addr % 64 != 0) begin
        cover_revisit[0]++;
      end
      reads_out.push_back(b);
      if (b.reason != 0) begin
        err_reads.push_back(b);
      end else begin
        foreach (b.lines[k]) begin
          read_lines_burst.push_back(b);
          read_lines_index.push_back(k);
        end
      end
    end

    // internal requests
    // A second request that req_next announced leaves only as the head.
    check(!req_next || req_valid, "req_next high with no request");
    if (req_next_seen) begin
      check(req_valid && (req_next || req_taken_seen), "the second request left the queue untaken");
    end
    req_next_seen  = req_next;
    req_taken_seen = req_valid && req_ready;
    if (req_valid && req_ready) begin
      Record r = new();
      Record old;
      last_progress = cycle;
      requests_seen++;
      if (requests_seen == 1) first_request_cycle = cycle;
      last_request_cycle = cycle;
      r.op = req.op;
      r.line = req.line;
      r.slot = int'(req.txn_id);
      r.read = (req.op == REQ_READ_ONCE);
      check(req.offset == '0 && req.atomic_op == AOP_ADD && req.atomic_size == '0,
            "request offset or atomic fields set");
      check(r.slot < IO_SLOTS, $sformatf("slot %0d out of range", r.slot));
      check(req.op inside {REQ_READ_ONCE, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL,
                           REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_UNIQUE_PTL_STASH}, $sformatf(
            "request op %s", req.op.name()));
      r.stash_tgt = int'(req.stash_tgt);
      if (r.slot < IO_SLOTS) begin
        old = slot_record[r.slot];
        if (old != null) begin
          check(old.read ? old.delivered : old.wdone_sent, $sformatf(
                "slot %0d reused while its line is still held", r.slot));
        end
        slot_record[r.slot] = r;
      end
      if (r.read) begin
        if (read_lines_burst.size() == 0) begin
          fail($sformatf("unexpected ReadOnce of line %h", r.line));
        end else begin
          Burst b = read_lines_burst.pop_front();
          int   k = read_lines_index.pop_front();
          check(r.line == b.lines[k], $sformatf("ReadOnce line %h, expected %h", r.line, b.lines[k]
                ));
          check(r.stash_tgt == 0, $sformatf("ReadOnce of line %h with stash target %0d", r.line,
                                             r.stash_tgt));
          b.records.push_back(r);
          for (int w = 0; w < 16; w++) r.data[w*32+:32] = $urandom;
          r.err = ($urandom % 100 < err_percent);
          read_home.push_back(timed(r, late_delay.exists(r.line) ? late_delay[r.line] :
                                    home_delay_min + $urandom % home_delay_max));
        end
      end else begin
        write_seen.push_back(r);
        write_home.push_back(timed(r, home_delay_min + $urandom % home_delay_max));
      end
    end
    match_writes();

    // read commands and data buffer reads
    if (read_cmd_valid && read_cmd_ready) begin
      read_cmd_record.cmd_sent = 1'b1;
      read_cmd_record = null;
    end
    if (buf_rd_valid && buf_rd_ready) begin
      Record r = htid_record[buf_rd_htid];
      last_progress = cycle;
      if (r == null || !r.read || !r.cmd_sent || r.delivered) begin
        fail($sformatf("data buffer read of htid %0d, which holds no read line", buf_rd_htid));
      end else begin
        r.delivered = 1'b1;
        htid_record[buf_rd_htid] = null;
      end
      return_pending = 1'b1;
      return_data = buffer[buf_rd_htid];
    end else begin
      return_pending = 1'b0;
    end

    // write commands and data buffer writes
    if (write_cmd_valid && write_cmd_ready) begin
      write_cmd_record.cmd_sent = 1'b1;
      write_cmd_record = null;
    end
    if (buf_wr_valid && buf_wr_ready) begin
      Record r = htid_record[buf_wr_htid];
      last_progress = cycle;
      if (r == null || r.read || !r.cmd_sent || r.copied) begin
        fail($sformatf("data buffer write of htid %0d, which no copy was asked for", buf_wr_htid));
      end else begin
        r.copied = 1'b1;
        r.copy_strb = buf_wr_strb;
        r.copy_data = buf_wr_data;
        htid_record[buf_wr_htid] = null;
        if (r.matched) check_copy(r);
        wdone_home.push_back(timed(r, late_delay.exists(r.line) ? late_delay[r.line] :
                                   home_delay_min + $urandom % home_delay_max));
      end
    end

    // B, checked when it first shows
    if (bvalid && !b_seen) begin
      int found = -1;
      b_seen = 1'b1;
      foreach (writes_out[i]) begin
        if (found < 0 && writes_out[i].id == bid) found = i;
      end
      if (found < 0) begin
        fail($sformatf("B for id %h with no write outstanding", bid));
      end else begin
        Burst b = writes_out[found];
        check(bresp == ((b.reason != 0) ? SLVERR : OKAY), $sformatf(
              "BRESP %0d for id %h, reason %0d", bresp, bid, b.reason));
        check(b.beats_done == b.len + 1, $sformatf("B for id %h before its last W beat", bid));
        check(b.records.size() == b.requests, $sformatf(
              "B for id %h after %0d of %0d line requests", bid, b.records.size(), b.requests));
        foreach (b.records[i]) begin
          check(b.records[i].wdone_sent && b.records[i].wdone_cycle < cycle, $sformatf(
                "B for id %h before the write of line %h finished", bid, b.records[i].line));
        end
        b.done_cycle = cycle;
        writes_out.delete(found);
      end
    end
    if (bvalid && bready) begin
      last_progress = cycle;
      b_seen = 1'b0;
    end

    // R
    if (rvalid && rready) begin
      int found = -1;
      last_progress = cycle;
      if (r_open) check(rid == r_open_id, $sformatf(
            "R beat for id %h inside a burst of id %h", rid, r_open_id));
      r_open = !rlast;
      r_open_id = rid;
      r_beats_seen++;
      if (r_beats_seen == 1) first_r_cycle = cycle;
      last_r_cycle = cycle;
      foreach (reads_out[i]) begin
        if (found < 0 && reads_out[i].id == rid) found = i;
      end
      if (found < 0) begin
        fail($sformatf("R beat for id %h with no read outstanding", rid));
      end else begin
        Burst b = reads_out[found];
        int   n = b.beats_done;
        check(rlast == (n == b.len), $sformatf("RLAST %0d at beat %0d of %0d", rlast, n, b.len + 1
              ));
        if (b.reason != 0) begin
          check(rresp == SLVERR && rdata == '0, $sformatf("refused read beat RRESP %0d", rresp));
        end else if (b.beat_line[n] >= b.records.size()) begin
          fail($sformatf("R beat of line %h before its ReadOnce", b.lines[b.beat_line[n]]));
        end else begin
          Record r = b.records[b.beat_line[n]];
          check(r.delivered, $sformatf("R beat of line %h before its data came", r.line));
          if (r.err) cover_bad_line++;
          check(rresp == (r.err ? SLVERR : OKAY), $sformatf(
                "RRESP %0d, line error %0d", rresp, r.err));
          for (int lane = 0; lane < 64; lane++) begin
            if (b.beat_lanes[n][lane] && rdata[lane*8+:8] !== r.data[lane*8+:8]) begin
              fail($sformatf(
                   "id %h beat %0d lane %0d: %h, expected %h",
                   rid,
                   n,
                   lane,
                   rdata[lane*8+:8],
                   r.data[lane*8+:8]
                   ));
              break;
            end
          end
        end
        b.beats_done++;
        if (b.beats_done == b.len + 1) begin
          b.done_cycle = cycle;
          reads_out.delete(found);
        end
      end
    end

    // wdone pulse sent this cycle
    if (wdone_valid) begin
      last_progress = cycle;
    end
  endtask

  // DRIVERS
  task automatic drive();
    int i;
    // AW
    if (!awvalid || aw_fire) begin
      awvalid <= 1'b0;
      awuser  <= IO_USER_W'({$urandom, $urandom});  // ignored while AWVALID is low
      if (aw_queue.size() != 0 && $urandom % 100 < master_valid_percent) begin
        Burst b = aw_queue[0];
        awvalid <= 1'b1;
        awid    <= b.id;
        awaddr  <= b.addr;
        awlen   <= 8'(b.len);
        awsize  <= 3'(b.size);
        awburst <= b.kind;
        awlock  <= b.lock;
        awuser  <= {STASH_TGT_W'(b.target), b.stash};
      end
    end
    // W, which may run ahead of AW
    if (!wvalid || w_fire) begin
      wvalid <= 1'b0;
      if (w_fire) begin
        w_beat++;
        if (w_beat == w_queue[0].len + 1) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end
      end
      if (w_queue.size() != 0 && $urandom % 100 < master_valid_percent) begin
        Burst b = w_queue[0];
        wvalid <= 1'b1;
        wdata  <= b.wdata[w_beat];
        wstrb  <= b.wstrb[w_beat];
        wlast  <= (w_beat == b.len);
      end
    end
    // AR
    if (!arvalid || ar_fire) begin
      arvalid <= 1'b0;
      if (ar_queue.size() != 0 && $urandom % 100 < master_valid_percent) begin
        Burst b = ar_queue[0];
        arvalid <= 1'b1;
        arid    <= b.id;
        araddr  <= b.addr;
        arlen   <= 8'(b.len);
        arsize  <= 3'(b.size);
        arburst <= b.kind;
        arlock  <= b.lock;
      end
    end
    rready <= ($urandom % 100 < master_ready_percent);
    bready <= ($urandom % 100 < master_ready_percent);
    req_ready <= (cycle >= stall_until) && ($urandom % 100 < req_ready_percent);

    // home: read commands
    if (!read_cmd_valid || read_cmd_fire) begin
      read_cmd_valid <= 1'b0;
      i = pick_due(read_home);
      if (i >= 0) begin
        int h = free_htid();
        if (h >= 0) begin
          Record r = read_home[i].record;
          read_home.delete(i);
          htid_record[h] = r;
          buffer[h] = r.data;
          read_cmd_record = r;
          read_cmd_valid <= 1'b1;
          read_cmd_slot  <= TXN_W'(r.slot);
          read_cmd_htid  <= HTID_W'(h);
          read_cmd_err   <= r.err;
        end
      end
    end
    // home: write commands
    if (!write_cmd_valid || write_cmd_fire) begin
      write_cmd_valid <= 1'b0;
      i = pick_due(write_home);
      if (i >= 0) begin
        int h = free_htid();
        if (h >= 0) begin
          Record r = write_home[i].record;
          write_home.delete(i);
          htid_record[h]   = r;
          write_cmd_record = r;
          write_cmd_valid <= 1'b1;
          write_cmd_slot  <= TXN_W'(r.slot);
          write_cmd_htid  <= HTID_W'(h);
        end
      end
    end
    // home: finished line writes
    wdone_valid <= 1'b0;
    i = pick_due(wdone_home);
    if (i >= 0) begin
      Record r = wdone_home[i].record;
      wdone_home.delete(i);
      r.wdone_sent  = 1'b1;
      r.wdone_cycle = cycle + 1;
      wdone_valid <= 1'b1;
      wdone_slot  <= TXN_W'(r.slot);
    end
    // data buffer
    buf_rd_data  <= return_pending ? return_data : 'x;
    buf_rd_ready <= ($urandom % 100 < buf_ready_percent);
    buf_wr_ready <= ($urandom % 100 < buf_ready_percent);
  endtask

  task automatic drop_master();
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    arvalid <= 1'b0;
    read_cmd_valid <= 1'b0;
    write_cmd_valid <= 1'b0;
    wdone_valid <= 1'b0;
    req_ready <= 1'b0;
  endtask

  bit running = 1'b0;

  always begin
    @(negedge clk);
    cycle++;
    sample ();
    @(posedge clk);
    #1;
    if (running && rst_n) drive();
    else drop_master();
    if (running && !idle() && cycle - last_progress > WATCHDOG) begin
      fail("no progress");
      $display("FAIL watchdog");
      $finish;
    end
  end

  // PHASES
  task automatic run_until_idle(longint limit);
    longint start = cycle;
    while (!idle() || u_dut.rvalid_o || u_dut.bvalid_o) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail("phase did not finish");
        return;
      end
    end
    repeat (10) @(posedge clk);
    check(!req_valid && !rvalid && !bvalid && !buf_wr_valid && !buf_rd_valid && !err_valid,
          "port not idle after all traffic completed");
  endtask

  task automatic reset_and_open(int sweep);
    rst_n = 1'b0;
    open  = 1'b0;
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (sweep) @(posedge clk);
    #1 open = 1'b1;
  endtask

  // An AW and an AR wait on the bus before open, so the first cycle with
  // READY high must take them.
  task automatic first_access();
    longint opened;
    running = 1'b0;
    forget_all();
    rst_n = 1'b0;
    open  = 1'b0;
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    running = 1'b1;
    begin
      automatic Burst b = good_burst(1'b1);
      b.stash  = 1'b1;
      b.target = AGENTS - 1;
      queue_burst(b);
    end
    queue_burst(good_burst(1'b0));
    master_valid_percent = 100;
    repeat (20) @(posedge clk);
    check(awvalid && arvalid && !awready && !arready, "bursts not waiting before open");
    #1 open = 1'b1;
    opened = cycle;
    while (!(awready && arready) && cycle - opened < 4) @(negedge clk);
    check(awready && arready && awvalid && arvalid, "READY not raised within two cycles of open");
    run_until_idle(20000);
    master_valid_percent = 70;
  endtask

  initial begin
    Burst stream;
    if (!$value$plusargs("err_percent=%d", err_percent)) err_percent = 10;

    // FIRST ACCESS AFTER RESET
    first_access();

    // REFUSALS
    for (int reason = REASON_TYPE; reason <= REASON_SLICE; reason++) begin
      queue_burst(refused_burst(1'b1, reason));
      queue_burst(refused_burst(1'b0, reason));
    end
    run_until_idle(20000);

    // WRITE STASHES
    // Good targets at both ends of the range, targets just past the agents and
    // at the top of the field, a four-line burst that logs once, a refused
    // burst with a bad target that logs only its refusal, and TARGET without
    // STASH.
    begin
      automatic int targets[6] = '{0, AGENTS - 1, AGENTS, 511, AGENTS + 1, 7};
      automatic bit flags[6] = '{1, 1, 1, 1, 1, 0};
      for (int n = 0; n < 6; n++) begin
        for (int full = 0; full < 2; full++) begin
          automatic Burst b = new();
          b.write = 1'b1;
          b.id = 8'h50 + 8'(n);
          b.size = 6;
          b.len = (n == 4) ? 3 : 0;
          b.kind = INCR;
          b.addr = random_pa(SLICE);
          b.addr[11:0] = '0;
          b.stash = flags[n];
          b.target = targets[n];
          queue_burst(b);
          foreach (b.wstrb[k]) b.wstrb[k] = full ? '1 : 64'h00FF_0000_FFFF_00F0;
        end
      end
      for (int reason = REASON_TYPE; reason <= REASON_SLICE; reason++) begin
        automatic Burst b = refused_burst(1'b1, reason);
        b.stash  = 1'b1;
        b.target = AGENTS + int'($urandom % ((1 << STASH_TGT_W) - AGENTS));
        queue_burst(b);
      end
    end
    run_until_idle(20000);

    // Narrow stash bursts that start inside a line and cross two or more,
    // each to a target of its own
    for (int n = 0; n < 6; n++) begin
      automatic Burst b = new();
      b.write = 1'b1;
      b.id = 8'h60 + 8'(n);
      b.size = 2 + n % 4;
      b.len = 15 + 8 * n;
      b.kind = INCR;
      b.addr = random_pa(SLICE);
      b.addr[11:0] = 12'(64 * n + (4 << (n % 4)));
      b.stash = 1'b1;
      b.target = (3 * n + 1) % AGENTS;
      queue_burst(b);
    end
    run_until_idle(20000);

    // WRAPS THAT VISIT THEIR FIRST LINE TWICE
    for (int offset = 8; offset < 128; offset += 40) begin
      queue_burst(wrap_burst(1'b1, offset));
      queue_burst(wrap_burst(1'b0, offset));
    end
    run_until_idle(20000);
    for (int offset = 8; offset < 128; offset += 40) begin
      automatic Burst b = wrap_burst(1'b1, offset);
      b.stash  = 1'b1;
      b.target = offset % AGENTS;
      queue_burst(b);
    end
    run_until_idle(20000);

    // STREAMING, one request per cycle with nothing held back
    req_ready_percent = 100;
    master_ready_percent = 100;
    master_valid_percent = 100;
    buf_ready_percent = 100;
    home_delay_max = 4;
    for (int write = 0; write < 2; write++) begin
      requests_seen = 0;
      r_beats_seen = 0;
      stream = stream_burst(write[0]);
      queue_burst(stream);
      foreach (stream.wstrb[n]) stream.wstrb[n] = '1;  // every line a request
      run_until_idle(20000);
      check(requests_seen == 64, $sformatf("stream made %0d requests", requests_seen));
      $display("64-line %s burst: %0d cycles from first to last request", write ? "write" : "read",
               last_request_cycle - first_request_cycle + 1);
      check(last_request_cycle - first_request_cycle + 1 <= 64,
            "a 64-line burst below one request per cycle");
      if (!write) begin
        $display("64-line read burst: %0d cycles from first to last R beat",
                 last_r_cycle - first_r_cycle + 1);
      end
    end
    requests_seen = 0;
    stream = stream_burst(1'b1);
    stream.stash = 1'b1;
    stream.target = AGENTS / 2;
    queue_burst(stream);
    foreach (stream.wstrb[n]) stream.wstrb[n] = '1;
    run_until_idle(20000);
    check(requests_seen == 64, $sformatf("stash stream made %0d requests", requests_seen));
    check(last_request_cycle - first_request_cycle + 1 <= 64,
          "a 64-line stash burst below one request per cycle");

    // ORDER PER ID
    // A read and a write whose lines are answered late, then reads and writes
    // of other IDs that are answered at once, then one more of each late ID.
    // The other IDs finish first, and each ID keeps its own order.
    begin
      Burst late[2];
      Burst again[2];
      Burst early[$];
      bit [47:0] late_pa;
      late_pa = 48'h0009_9990_0000;
      late_pa[15:12] = SLICE;
      home_delay_max = 4;
      for (int write = 0; write < 2; write++) begin
        late[write] = line_burst(write[0], 8'h21 + 8'(write), late_pa + 48'(64 * write));
        late_delay[line_of_pa(late[write].addr)] = 600;
      end
      for (int i = 0; i < 12; i++) begin
        early.push_back(line_burst(i[0], 8'h30 + 8'(i), random_pa(SLICE)));
      end
      for (int write = 0; write < 2; write++) begin
        again[write] = line_burst(write[0], late[write].id, random_pa(SLICE));
      end
      run_until_idle(20000);
      foreach (early[i]) begin
        check(early[i].done_cycle >= 0 &&
              early[i].done_cycle < late[early[i].write].done_cycle, $sformatf(
              "%s of id %h at cycle %0d, not ahead of the late one of id %h at %0d",
              early[i].write ? "B" : "R", early[i].id, early[i].done_cycle,
              late[early[i].write].id, late[early[i].write].done_cycle));
      end
      for (int write = 0; write < 2; write++) begin
        check(again[write].done_cycle > late[write].done_cycle, $sformatf(
              "second burst of id %h done at cycle %0d, before the first at %0d", again[write].id,
              again[write].done_cycle, late[write].done_cycle));
      end
      late_delay.delete();
    end

    // LATENCY, reads answered 130 cycles after their request, four bursts of 64 lines
    home_delay_min = 130;
    home_delay_max = 1;
    requests_seen  = 0;
    for (int i = 0; i < 4; i++) queue_burst(stream_burst(1'b0));
    run_until_idle(20000);
    check(requests_seen == 256, $sformatf("latency stream made %0d requests", requests_seen));
    $display("256 reads against 130 cycles of home latency: %0d cycles from first to last request",
             last_request_cycle - first_request_cycle + 1);
    check(last_request_cycle - first_request_cycle + 1 <= 301,
          "reads against 130 cycles of latency below 0.85 lines per cycle");
    home_delay_min = 0;

    // REQUESTS HELD BACK, then released
    stall_until = cycle + 400;
    queue_random(40, 0);
    run_until_idle(40000);
    check(cycle > stall_until, "stalled phase ended before the stall");

    // RANDOM TRAFFIC
    req_ready_percent = 70;
    master_ready_percent = 70;
    master_valid_percent = 70;
    buf_ready_percent = 70;
    home_delay_max = 150;
    queue_random(1500, 5);
    run_until_idle(2000000);

    // RESET IN MID-TRAFFIC
    // The reset lands while a write burst has some of its beats in and a
    // read burst has some of its beats out.
    queue_random(300, 5);
    repeat (500) @(posedge clk);
    while (!(w_open.size() != 0 && w_open[0].beats_done != 0 && reads_out.size() != 0 &&
             reads_out[0].beats_done != 0)) begin
      @(posedge clk);
      if (idle()) begin
        fail("traffic ended before a reset in mid-burst");
        break;
      end
    end
    #3;
    running = 1'b0;
    rst_n = 1'b0;
    open = 1'b0;
    forget_all();
    repeat (3) @(posedge clk);
    first_access();
    queue_random(300, 5);
    run_until_idle(400000);

    // COVER POINTS
    for (int dir = 0; dir < 2; dir++) begin
      for (int reason = 0; reason <= REASON_SLICE; reason++) begin
        check(cover_refused[dir][reason] != 0, $sformatf(
              "no %s burst with reason %0d", dir ? "write" : "read", reason));
      end
      check(cover_revisit[dir] != 0, "no wrap that visits its first line twice");
    end
    check(cover_empty_line != 0 && cover_full != 0 && cover_partial != 0,
          "write lines not all of empty, full and partial");
    check(cover_bad_line != 0 && cover_narrow != 0 && cover_lock != 0,
          "no read error line, narrow write or exclusive access");
    check(cover_slots_out != 0 && cover_request_wait != 0 && cover_request_next != 0,
          "slots never ran out, requests never waited or never had a second one behind");
    check(cover_stash_full != 0 && cover_stash_partial != 0, "no full or no partial stash line");
    check(cover_bad_stash != 0 && cover_refused_bad_target != 0 && cover_plain_with_target != 0,
          "no bad stash target, refused burst with one, or plain burst with TARGET set");
    check(cover_stash_lines[0] != 0 && cover_stash_lines[1] != 0 && cover_stash_revisit != 0,
          "no single-line or multi-line stash burst, or no stash wrap visiting a line twice");
    $display("cover: stash bursts of one line %0d, of several %0d, wraps visiting twice %0d",
             cover_stash_lines[0], cover_stash_lines[1], cover_stash_revisit);
    $display("cover: stash lines full %0d partial %0d, bad targets %0d, refused with bad target %0d, plain with TARGET %0d",
             cover_stash_full, cover_stash_partial, cover_bad_stash, cover_refused_bad_target,
             cover_plain_with_target);
    $display("cover: refused reads %p writes %p, wraps %p, lines empty %0d full %0d partial %0d",
             cover_refused[0], cover_refused[1], cover_revisit, cover_empty_line, cover_full,
             cover_partial);
    $display(
        "cover: error lines %0d, narrow writes %0d, exclusive %0d, no-slot cycles %0d, waits %0d, second requests %0d",
        cover_bad_line, cover_narrow, cover_lock, cover_slots_out, cover_request_wait,
        cover_request_next);
    $display("%0d checks, %0d errors, %0d cycles", checks, errors, cycle);
    if (errors == 0) $display("PASS io_port");
    else $display("FAIL io_port");
    $finish;
  end

endmodule
