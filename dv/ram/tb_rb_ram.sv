// Random traffic on both RAM wrappers at flop and macro sizes, checked against reference arrays.

module tb_rb_ram;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned BENCHES = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [BENCHES-1:0] done;
  int unsigned errors[BENCHES];
  int unsigned reads[BENCHES];
  string names[BENCHES] = '{"ram_1p_flops", "ram_1p_macros", "ram_1r1w_flops", "ram_1r1w_macros"};

  always #1 clk = ~clk;

  // BENCHES
  // Sizes are picked so that tiles are partly used in depth and in width, and
  // the flop depths are not powers of two.
  tb_rb_ram_1p_bench #(
      .DEPTH (24),
      .WIDTH (40),
      .CYCLES(CYCLES)
  ) u_1p_flops (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0]),
      .reads (reads[0])
  );

  tb_rb_ram_1p_bench #(
      .DEPTH (600),
      .WIDTH (300),
      .CYCLES(CYCLES)
  ) u_1p_macros (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1]),
      .reads (reads[1])
  );

  tb_rb_ram_1r1w_bench #(
      .DEPTH (48),
      .WIDTH (72),
      .CYCLES(CYCLES)
  ) u_1r1w_flops (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .errors(errors[2]),
      .reads (reads[2])
  );

  tb_rb_ram_1r1w_bench #(
      .DEPTH (300),
      .WIDTH (100),
      .CYCLES(CYCLES)
  ) u_1r1w_macros (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[3]),
      .errors(errors[3]),
      .reads (reads[3])
  );

  // RESET AND REPORT
  // A second reset lands in the middle of the random traffic, and the contents
  // must survive it.
  initial begin
    int unsigned total_errors;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES / 2 + 600) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    wait (&done);
    total_errors = 0;
    for (int i = 0; i < BENCHES; i++) begin
      total_errors += errors[i];
      if (errors[i] == 0 && reads[i] > CYCLES / 4) begin
        $display("PASS %s: %0d reads checked", names[i], reads[i]);
      end else begin
        $display("FAIL %s: %0d errors in %0d reads", names[i], errors[i], reads[i]);
      end
    end
    if (total_errors == 0) begin
      $display("PASS tb_rb_ram");
    end else begin
      $display("FAIL tb_rb_ram");
    end
    $finish;
  end

  initial begin
    #(100 * CYCLES);
    $fatal(1, "FAIL tb_rb_ram: timed out");
  end

endmodule

module tb_rb_ram_1p_bench #(
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned CYCLES = 1000
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        done,
    output int unsigned errors,
    output int unsigned reads
);
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              req;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model        [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic [ WIDTH-1:0] pending_data;
  bit                expect_valid;
  bit                read_pending;
  logic [ADDR_W-1:0] last_write;

  rb_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int i = 0; i < (WIDTH + 31) / 32; i++) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Inputs that the wrapper must ignore are driven unknown.
  task automatic drive_idle();
    req   = 1'b0;
    we    = 1'($urandom());
    addr  = 'x;
    wdata = 'x;
  endtask

  // Runs at each falling edge, after the rising edge that answered the
  // previous cycle's read.
  task automatic check_read_data();
    if (read_pending) begin
      expected     = pending_data;
      expect_valid = 1'b1;
      read_pending = 1'b0;
      reads++;
    end
    if (expect_valid && rdata !== expected) begin
      errors++;
      if (errors <= 10) begin
        $error("rdata %h, expected %h", rdata, expected);
      end
    end
  endtask

  initial begin
    done         = 1'b0;
    errors       = 0;
    reads        = 0;
    expect_valid = 1'b0;
    read_pending = 1'b0;
    last_write   = '0;
    drive_idle();

    // FILL
    wait (rst_n);
    @(negedge clk);
    for (int a = 0; a < DEPTH; a++) begin
      req      = 1'b1;
      we       = 1'b1;
      addr     = ADDR_W'(a);
      wdata    = random_word();
      model[a] = wdata;
      @(negedge clk);
    end

    // RANDOM TRAFFIC
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (!rst_n) begin
        expect_valid = 1'b0;
        read_pending = 1'b0;
        drive_idle();
      end else begin
        automatic int unsigned kind = $urandom_range(99);
        check_read_data();
        if (kind < 20) begin
          drive_idle();
        end else if (kind < 55) begin
          req         = 1'b1;
          we          = 1'b1;
          addr        = ADDR_W'($urandom_range(DEPTH - 1));
          wdata       = random_word();
          model[addr] = wdata;
          last_write  = addr;
        end else begin
          req          = 1'b1;
          we           = 1'b0;
          addr         = ($urandom_range(3) == 0) ? last_write : ADDR_W'($urandom_range(DEPTH - 1));
          wdata        = 'x;
          pending_data = model[addr];
          read_pending = 1'b1;
        end
      end
      @(negedge clk);
    end

    // DRAIN
    drive_idle();
    repeat (2) begin
      check_read_data();
      @(negedge clk);
    end
    done = 1'b1;
  end

endmodule

module tb_rb_ram_1r1w_bench #(
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned CYCLES = 1000
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        done,
    output int unsigned errors,
    output int unsigned reads
);
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] wmask;

  logic [ WIDTH-1:0] model        [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic [ WIDTH-1:0] pending_data;
  bit                expect_valid;
  bit                read_pending;

  rb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .wmask_i(wmask)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int i = 0; i < (WIDTH + 31) / 32; i++) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  task automatic drive_read_idle();
    re    = 1'b0;
    raddr = 'x;
  endtask

  task automatic drive_write_idle();
    we    = 1'b0;
    waddr = 'x;
    wdata = 'x;
    wmask = 'x;
  endtask

  task automatic check_read_data();
    if (read_pending) begin
      expected     = pending_data;
      expect_valid = 1'b1;
      read_pending = 1'b0;
      reads++;
    end
    if (expect_valid && rdata !== expected) begin
      errors++;
      if (errors <= 10) begin
        $error("rdata %h, expected %h", rdata, expected);
      end
    end
  endtask

  initial begin
    done         = 1'b0;
    errors       = 0;
    reads        = 0;
    expect_valid = 1'b0;
    read_pending = 1'b0;
    drive_read_idle();
    drive_write_idle();

    // FILL
    wait (rst_n);
    @(negedge clk);
    for (int a = 0; a < DEPTH; a++) begin
      we       = 1'b1;
      waddr    = ADDR_W'(a);
      wdata    = random_word();
      wmask    = '1;
      model[a] = wdata;
      @(negedge clk);
    end
    drive_write_idle();

    // RANDOM TRAFFIC
    // A third of the cycles that both read and write use one address, which
    // must return the word from before the write.
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (!rst_n) begin
        expect_valid = 1'b0;
        read_pending = 1'b0;
        drive_read_idle();
        drive_write_idle();
      end else begin
        automatic bit do_read = ($urandom_range(99) < 60);
        automatic bit do_write = ($urandom_range(99) < 60);
        check_read_data();

        if (do_write) begin
          we    = 1'b1;
          waddr = ADDR_W'($urandom_range(DEPTH - 1));
          wdata = random_word();
          case ($urandom_range(
              3
          ))
            0: wmask = '1;
            1: wmask = '0;
            default: wmask = random_word();
          endcase
        end else begin
          drive_write_idle();
        end

        if (do_read) begin
          re = 1'b1;
          if (do_write && $urandom_range(2) == 0) begin
            raddr = waddr;
          end else begin
            raddr = ADDR_W'($urandom_range(DEPTH - 1));
          end
          pending_data = model[raddr];
          read_pending = 1'b1;
        end else begin
          drive_read_idle();
        end

        if (do_write) begin
          model[waddr] = (model[waddr] & ~wmask) | (wdata & wmask);
        end
      end
      @(negedge clk);
    end

    // DRAIN
    drive_read_idle();
    drive_write_idle();
    repeat (2) begin
      check_read_data();
      @(negedge clk);
    end
    done = 1'b1;
  end

endmodule
