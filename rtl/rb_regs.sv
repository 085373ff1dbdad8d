// APB register block: status, error log, ECC injection, scrubber, partition setup, regulators and counters.

`include "rb_assert.svh"

module rb_regs
  import rb_pkg::*;
#(
    parameter int ERR_SOURCES = 8,
    localparam int WEIGHT_W = 8,
    localparam int REG_CAP_W = 9,
    localparam int OCCUPANCY_W = $clog2(REQ_ENTRIES + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [SLICE_W-1:0] slice_id_i,
    input logic               sweep_done_i,

    // APB SLAVE
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [APB_DATA_W-1:0] apb_pwdata_i,
    output logic [APB_DATA_W-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,

    // ERROR LOG
    input  logic    [ERR_SOURCES-1:0] err_valid_i,
    input  rb_err_t [ERR_SOURCES-1:0] err_i,
    output logic                      irq_o,

    // ECC INJECTION
    output logic               ecc_inject_valid_o,
    output logic [  SET_W-1:0] ecc_inject_set_o,
    output logic [  WAY_W-1:0] ecc_inject_way_o,
    output logic [FCODE_W-1:0] ecc_inject_mask_o,   // bits of the stored word to flip
    input  logic               ecc_inject_done_i,

    // SCRUBBER
    output logic                        scrub_enable_o,
    output logic [SCRUB_INTERVAL_W-1:0] scrub_interval_o,
    output logic                        scrub_interval_write_o,  // INTERVAL written this cycle
    input  logic [           SET_W-1:0] scrub_set_i,
    input  logic [  SCRUB_PASSES_W-1:0] scrub_passes_i,

    // PARTITION SETUP
    output logic [PARTITIONS-1:0][ WEIGHT_W-1:0] part_weight_o,
    output logic [PARTITIONS-1:0][REG_CAP_W-1:0] part_cap_o,
    output logic [    AGENTS-1:0][   PART_W-1:0] agent_part_o,
    output logic [  IO_PORTS-1:0][   PART_W-1:0] io_part_o,
    output logic [PARTITIONS-1:0]                stash_cross_o,

    // COUNTER EVENTS
    input logic                                   done_valid_i,
    input logic [    PART_W-1:0]                  done_partition_i,
    input logic [PARTITIONS-1:0][OCCUPANCY_W-1:0] part_occupancy_i,

    // STASH EVENTS
    input logic                          stash_placed_valid_i,
    input logic                          stash_declined_valid_i,
    input logic [PART_W-1:0]             stash_answer_part_i,
    input logic [       1:0]             stash_dropped_valid_i,   // decision, failed memory read
    input logic [       1:0][PART_W-1:0] stash_dropped_part_i,

    // BANDWIDTH REGULATORS
    output rb_bw_ctrl_t [PARTITIONS-1:0]                 bw_ctrl_o,
    input  logic        [PARTITIONS-1:0][BW_COUNT_W-1:0] bw_reads_i,
    input  logic        [PARTITIONS-1:0][BW_COUNT_W-1:0] bw_writes_i,
    input  logic        [PARTITIONS-1:0][BW_COUNT_W-1:0] bw_throttled_i
);

  // REGISTER LAYOUT
  localparam int BYTE_W = 2;
  localparam int CODE_LOW = int'(ERR_ECC_CORRECTED);
  localparam int CODE_HIGH = int'(ERR_BAD_STASH);
  localparam int SOURCE_W = $clog2(ERR_SOURCES + 1);

  localparam int STATUS_SWEEP_DONE = 0;
  localparam int STATUS_IRQ = 1;
  localparam int STATUS_SLICE_LSB = 4;

  localparam logic [CODE_HIGH:CODE_LOW] IRQ_ENABLE_RESET = 11'h00A;  // codes 2 and 4

  localparam int ERR_COUNT_W = 12;
  localparam int ERR_COUNT_LSB = 16;
  localparam int ERR_CLEAR = 31;
  localparam logic [ERR_COUNT_W-1:0] ERR_COUNT_MAX = '1;

  localparam int INJECT_ARM = 0;
  localparam int INJECT_DOUBLE = 1;
  localparam int INJECT_WAY_LSB = 4;
  localparam int INJECT_WAY_W = 4;
  localparam int INJECT_BIT_LSB = 8;
  localparam int INJECT_BIT_W = 7;
  localparam int INJECT_SET_LSB = 16;
  localparam int INJECT_SET_W = 11;

  localparam int SCRUB_ENABLE = 0;
  localparam int SCRUB_SET_FIELD_W = 11;

  localparam int MAP_SLOT_W = 4;  // map field pitch, PART_W bits used
  localparam int MAP_WORD_W = 3;  // eight AGENT_MAP words
  localparam int MAP_AGENTS_PER_WORD = APB_DATA_W / MAP_SLOT_W;

  localparam int COUNTER_W = 48;
  localparam int LOW_W = APB_DATA_W;
  localparam int HIGH_W = COUNTER_W - LOW_W;
  localparam int STAT_COUNTERS = 2 * PARTITIONS;  // completions and wait, per partition
  localparam int STAT_W = $clog2(STAT_COUNTERS);
  localparam int KIND_WAIT = 1;

  localparam int STASH_KINDS = 3;  // placed, declined, dropped
  localparam int STASH_COUNTERS = STASH_KINDS * PARTITIONS;
  localparam int STASH_W = 32;
  localparam int KIND_PLACED = 0;
  localparam int KIND_DECLINED = 1;
  localparam int KIND_DROPPED = 2;

  localparam int BW_ENABLE = 0;
  localparam int BW_RATE_LSB = 4;
  localparam int BW_BURST_LSB = 16;

  // block decode compares the address above the block's own index bits
  localparam int ARRAY_LSB = BYTE_W + PART_W;
  localparam int MAP_LSB = BYTE_W + MAP_WORD_W;
  localparam int COUNTER_HALF = BYTE_W;
  localparam int COUNTER_LSB = BYTE_W + 1;
  localparam int COUNTER_BLOCK_LSB = COUNTER_LSB + STAT_W;

  // ADDRESS DECODE
  logic                  aligned;
  logic                  sel_status;
  logic                  sel_irq_enable;
  logic                  sel_err_first;
  logic                  sel_err_info;
  logic                  sel_err_count;
  logic                  sel_ecc_inject;
  logic                  sel_scrub_ctrl;
  logic                  sel_scrub_interval;
  logic                  sel_scrub_set;
  logic                  sel_scrub_passes;
  logic                  sel_weight;
  logic                  sel_cap;
  logic                  sel_agent_map;
  logic                  sel_io_map;
  logic                  sel_counter;
  logic                  sel_stash_cross;
  logic                  sel_stash_placed;
  logic                  sel_stash_declined;
  logic                  sel_stash_dropped;
  logic                  sel_bw_ctrl;
  logic                  sel_bw_reads;
  logic                  sel_bw_writes;
  logic                  sel_bw_throttled;
  logic                  mapped;
  logic [    PART_W-1:0] array_index;
  logic [MAP_WORD_W-1:0] map_index;
  logic [    STAT_W-1:0] counter_index;
  logic                  counter_high;

  assign aligned = apb_paddr_i[BYTE_W-1:0] == '0;
  assign sel_status = aligned && apb_paddr_i == REG_STATUS;
  assign sel_irq_enable = aligned && apb_paddr_i == REG_IRQ_ENABLE;
  assign sel_err_first = aligned && apb_paddr_i == REG_ERR_FIRST;
  assign sel_err_info = aligned && apb_paddr_i == REG_ERR_INFO;
  assign sel_err_count = aligned && apb_paddr_i == REG_ERR_COUNT;
  assign sel_ecc_inject = aligned && apb_paddr_i == REG_ECC_INJECT;
  assign sel_scrub_ctrl = aligned && apb_paddr_i == REG_SCRUB_CTRL;
  assign sel_scrub_interval = aligned && apb_paddr_i == REG_SCRUB_INTERVAL;
  assign sel_scrub_set = aligned && apb_paddr_i == REG_SCRUB_SET;
  assign sel_scrub_passes = aligned && apb_paddr_i == REG_SCRUB_PASSES;
  assign sel_weight = aligned &&
      apb_paddr_i[APB_ADDR_W-1:ARRAY_LSB] == REG_PART_WEIGHT[APB_ADDR_W-1:ARRAY_LSB];
  assign sel_cap = aligned &&
      apb_paddr_i[APB_ADDR_W-1:ARRAY_LSB] == REG_PART_CAP[APB_ADDR_W-1:ARRAY_LSB];
  assign sel_agent_map = aligned &&
      apb_paddr_i[APB_ADDR_W-1:MAP_LSB] == REG_AGENT_MAP[APB_ADDR_W-1:MAP_LSB];
  assign sel_io_map = aligned && apb_paddr_i == REG_IO_MAP;
  assign sel_counter = aligned &&
      apb_paddr_i[APB_ADDR_W-1:COUNTER_BLOCK_LSB] == REG_COUNTERS[APB_ADDR_W-1:COUNTER_BLOCK_LSB];
  assign sel_stash_cross = aligned && apb_paddr_i == REG_STASH_CROSS;
  assign sel_stash_placed = aligned &&
      apb_paddr_i[APB_ADDR_W-1:ARRAY_LSB] == REG_STASH_PLACED[APB_ADDR_W-1:ARRAY_LSB];
  assign sel_stash_declined = aligned &&
      apb_paddr_i[APB_ADDR_W-1:ARRAY_LSB] == REG_STASH_DECLINED[APB_ADDR_W-1:ARRAY_LSB];
  assign sel_stash_dropped = aligned &&
      apb_paddr_i[APB_ADDR_W-1:ARRAY_LSB] == REG_STASH_DROPPED[APB_ADDR_W-1:ARRAY_LSB];
  assign sel_bw_ctrl = aligned &&
      apb_paddr_i[APB_ADDR_W-1:ARRAY_LSB] == REG_BW_CTRL[APB_ADDR_W-1:ARRAY_LSB];
  assign sel_bw_reads = aligned &&
      apb_paddr_i[APB_ADDR_W-1:ARRAY_LSB] == REG_BW_READS[APB_ADDR_W-1:ARRAY_LSB];
  assign sel_bw_writes = aligned &&
      apb_paddr_i[APB_ADDR_W-1:ARRAY_LSB] == REG_BW_WRITES[APB_ADDR_W-1:ARRAY_LSB];
  assign sel_bw_throttled = aligned &&
      apb_paddr_i[APB_ADDR_W-1:ARRAY_LSB] == REG_BW_THROTTLED[APB_ADDR_W-1:ARRAY_LSB];

  assign mapped = sel_status || sel_irq_enable || sel_err_first || sel_err_info || sel_err_count
      || sel_ecc_inject || sel_scrub_ctrl || sel_scrub_interval || sel_scrub_set
      || sel_scrub_passes || sel_weight || sel_cap || sel_agent_map || sel_io_map || sel_counter
      || sel_stash_cross || sel_stash_placed || sel_stash_declined || sel_stash_dropped
      || sel_bw_ctrl || sel_bw_reads || sel_bw_writes || sel_bw_throttled;

  assign array_index = apb_paddr_i[BYTE_W+:PART_W];
  assign map_index = apb_paddr_i[BYTE_W+:MAP_WORD_W];
  assign counter_index = apb_paddr_i[COUNTER_LSB+:STAT_W];
  assign counter_high = apb_paddr_i[COUNTER_HALF];

  // APB PHASES
  // The decode, read data and PSLVERR are all taken at the end of the setup
  // phase, so neither PRDATA nor a register write waits on the address decode.
  logic                  ready_q;
  logic                  read_sample;
  logic                  access_done;
  logic                  write_access;
  logic [APB_DATA_W-1:0] read_value;
  logic [APB_DATA_W-1:0] read_data_q;
  logic                  slverr_q;
  logic                  write_irq_enable_q;
  logic                  write_err_count_q;
  logic                  write_ecc_inject_q;
  logic                  write_scrub_ctrl_q;
  logic                  write_scrub_interval_q;
  logic                  write_weight_q;
  logic                  write_cap_q;
  logic                  write_agent_map_q;
  logic                  write_io_map_q;
  logic                  write_stash_cross_q;
  logic                  write_bw_ctrl_q;
  logic [MAP_WORD_W-1:0] write_index_q;

  assign read_sample  = apb_psel_i && (!apb_penable_i || !ready_q);
  assign access_done  = apb_psel_i && apb_penable_i && ready_q;
  assign write_access = access_done && apb_pwrite_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q                <= 1'b0;
      read_data_q            <= '0;
      slverr_q               <= 1'b0;
      write_irq_enable_q     <= 1'b0;
      write_err_count_q      <= 1'b0;
      write_ecc_inject_q     <= 1'b0;
      write_scrub_ctrl_q     <= 1'b0;
      write_scrub_interval_q <= 1'b0;
      write_weight_q         <= 1'b0;
      write_cap_q            <= 1'b0;
      write_agent_map_q      <= 1'b0;
      write_io_map_q         <= 1'b0;
      write_stash_cross_q    <= 1'b0;
      write_bw_ctrl_q        <= 1'b0;
      write_index_q          <= '0;
    end else begin
      ready_q <= 1'b1;
      if (read_sample) begin
        read_data_q            <= apb_pwrite_i ? '0 : read_value;
        slverr_q               <= !mapped;
        write_irq_enable_q     <= apb_pwrite_i && sel_irq_enable;
        write_err_count_q      <= apb_pwrite_i && sel_err_count;
        write_ecc_inject_q     <= apb_pwrite_i && sel_ecc_inject;
        write_scrub_ctrl_q     <= apb_pwrite_i && sel_scrub_ctrl;
        write_scrub_interval_q <= apb_pwrite_i && sel_scrub_interval;
        write_weight_q         <= apb_pwrite_i && sel_weight;
        write_cap_q            <= apb_pwrite_i && sel_cap;
        write_agent_map_q      <= apb_pwrite_i && sel_agent_map;
        write_io_map_q         <= apb_pwrite_i && sel_io_map;
        write_stash_cross_q    <= apb_pwrite_i && sel_stash_cross;
        write_bw_ctrl_q        <= apb_pwrite_i && sel_bw_ctrl;
        write_index_q          <= map_index;
      end else if (access_done) begin
        read_data_q <= '0;
        slverr_q    <= 1'b0;
      end
    end
  end

  assign apb_prdata_o  = read_data_q;
  assign apb_pready_o  = ready_q;
  assign apb_pslverr_o = slverr_q;

  // ERROR INPUT STAGE
  logic    [ERR_SOURCES-1:0] err_valid_q;
  rb_err_t [ERR_SOURCES-1:0] err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= '0;
      err_q       <= '0;
    end else begin
      err_valid_q <= err_valid_i;
      err_q       <= err_i;
    end
  end

  // ERROR PICK STAGE
  // A source wins when no other valid source has a lower code, or the same
  // code at a lower index. Every pair is compared in parallel to keep the
  // stage shallow.
  logic    [   ERR_SOURCES-1:0] err_wins;
  rb_err_t                      pick;
  logic    [CODE_HIGH:CODE_LOW] pick_pending;
  logic                         pick_valid_q;
  rb_err_t                      pick_q;
  logic    [      SOURCE_W-1:0] pick_number_q;
  logic    [CODE_HIGH:CODE_LOW] pick_pending_q;

  always_comb begin
    for (int s = 0; s < ERR_SOURCES; s++) begin
      err_wins[s] = err_valid_q[s];
      for (int t = 0; t < ERR_SOURCES; t++) begin
        if (t < s && err_valid_q[t] && err_q[t].code <= err_q[s].code) err_wins[s] = 1'b0;
        if (t > s && err_valid_q[t] && err_q[t].code < err_q[s].code) err_wins[s] = 1'b0;
      end
    end
  end

  always_comb begin
    pick = '0;
    for (int s = 0; s < ERR_SOURCES; s++) begin
      if (err_wins[s]) pick = pick | err_q[s];
    end
  end

  always_comb begin
    pick_pending = '0;
    for (int s = 0; s < ERR_SOURCES; s++) begin
      for (int c = CODE_LOW; c <= CODE_HIGH; c++) begin
        if (err_valid_q[s] && err_q[s].code == rb_err_e'(c)) pick_pending[c] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q   <= 1'b0;
      pick_q         <= '0;
      pick_number_q  <= '0;
      pick_pending_q <= '0;
    end else begin
      pick_valid_q   <= |err_valid_q;
      pick_q         <= pick;
      pick_number_q  <= SOURCE_W'($countones(err_valid_q));
      pick_pending_q <= pick_pending;
    end
  end

  // ERROR LOG
  logic    [CODE_HIGH:CODE_LOW] irq_enable_d;
  logic    [CODE_HIGH:CODE_LOW] irq_enable_q;
  logic    [CODE_HIGH:CODE_LOW] pending_d;
  logic    [CODE_HIGH:CODE_LOW] pending_q;
  logic    [CODE_HIGH:CODE_LOW] pending_clear;
  logic                         log_clear;
  logic    [     ERR_COUNT_W:0] count_sum;
  logic    [   ERR_COUNT_W-1:0] err_count_d;
  logic    [   ERR_COUNT_W-1:0] err_count_q;
  rb_err_t                      err_first_d;
  rb_err_t                      err_first_q;
  rb_err_t                      err_latest_d;
  rb_err_t                      err_latest_q;
  logic                         irq_d;
  logic                         irq_q;

  assign log_clear = write_access && write_err_count_q && apb_pwdata_i[ERR_CLEAR];
  assign pending_clear = (write_access && write_err_count_q) ?
      apb_pwdata_i[CODE_HIGH:CODE_LOW] : '0;

  // An error logged in the cycle of a clear is kept, for CLEAR and for W1C.
  always_comb begin
    irq_enable_d = irq_enable_q;
    if (write_access && write_irq_enable_q) irq_enable_d = apb_pwdata_i[CODE_HIGH:CODE_LOW];

    pending_d   = (pending_q & ~pending_clear) | pick_pending_q;

    count_sum   = {1'b0, err_count_q} + (ERR_COUNT_W + 1)'(pick_number_q);
    err_count_d = count_sum[ERR_COUNT_W] ? ERR_COUNT_MAX : count_sum[ERR_COUNT_W-1:0];
    if (log_clear) err_count_d = ERR_COUNT_W'(pick_number_q);

    err_first_d = log_clear ? '0 : err_first_q;
    if (pick_valid_q && (log_clear || err_count_q == '0)) err_first_d = pick_q;

    err_latest_d = log_clear ? '0 : err_latest_q;
    if (pick_valid_q) err_latest_d = pick_q;

    irq_d = |(pending_d & irq_enable_d);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= IRQ_ENABLE_RESET;
      pending_q    <= '0;
      err_count_q  <= '0;
      err_first_q  <= '0;
      err_latest_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_enable_q <= irq_enable_d;
      pending_q    <= pending_d;
      err_count_q  <= err_count_d;
      err_first_q  <= err_first_d;
      err_latest_q <= err_latest_d;
      irq_q        <= irq_d;
    end
  end

  assign irq_o = irq_q;

  // ECC INJECTION
  logic                    inject_arm_q;
  logic                    inject_double_q;
  logic [INJECT_WAY_W-1:0] inject_way_q;
  logic [INJECT_BIT_W-1:0] inject_bit_q;
  logic [INJECT_SET_W-1:0] inject_set_q;
  logic [     FCODE_W-1:0] inject_single;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_arm_q    <= 1'b0;
      inject_double_q <= 1'b0;
      inject_way_q    <= '0;
      inject_bit_q    <= '0;
      inject_set_q    <= '0;
    end else if (write_access && write_ecc_inject_q) begin
      inject_arm_q    <= apb_pwdata_i[INJECT_ARM];
      inject_double_q <= apb_pwdata_i[INJECT_DOUBLE];
      inject_way_q    <= apb_pwdata_i[INJECT_WAY_LSB+:INJECT_WAY_W];
      inject_bit_q    <= apb_pwdata_i[INJECT_BIT_LSB+:INJECT_BIT_W];
      inject_set_q    <= apb_pwdata_i[INJECT_SET_LSB+:INJECT_SET_W];
    end else if (ecc_inject_done_i) begin
      inject_arm_q <= 1'b0;
    end
  end

  // A shift at or past the word width leaves zero, which gives the rule that
  // such a BIT flips nothing, and drops BIT + 1 off the top of the word.
  assign inject_single = FCODE_W'(1) << inject_bit_q;
  assign ecc_inject_mask_o = inject_single | (inject_double_q ? inject_single << 1 : '0);
  assign ecc_inject_valid_o = inject_arm_q;
  assign ecc_inject_set_o = inject_set_q[SET_W-1:0];
  assign ecc_inject_way_o = inject_way_q[WAY_W-1:0];

  // SCRUBBER
  // The write pulse leaves a flop with the new INTERVAL, so the scrubber
  // reloads its counter in the cycle the write takes effect.
  logic                        scrub_enable_q;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval_q;
  logic                        scrub_interval_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_enable_q         <= 1'b0;
      scrub_interval_q       <= SCRUB_INTERVAL_RESET;
      scrub_interval_write_q <= 1'b0;
    end else begin
      scrub_interval_write_q <= write_access && write_scrub_interval_q;
      if (write_access && write_scrub_ctrl_q) scrub_enable_q <= apb_pwdata_i[SCRUB_ENABLE];
      if (write_access && write_scrub_interval_q) begin
        scrub_interval_q <= apb_pwdata_i[SCRUB_INTERVAL_W-1:0];
      end
    end
  end

  assign scrub_enable_o         = scrub_enable_q;
  assign scrub_interval_o       = scrub_interval_q;
  assign scrub_interval_write_o = scrub_interval_write_q;

  // PARTITION SETUP
  logic [PARTITIONS-1:0][ WEIGHT_W-1:0] weight_q;
  logic [PARTITIONS-1:0][REG_CAP_W-1:0] cap_q;
  logic [    AGENTS-1:0][   PART_W-1:0] agent_part_q;
  logic [  IO_PORTS-1:0][   PART_W-1:0] io_part_q;
  logic [PARTITIONS-1:0]                stash_cross_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < PARTITIONS; p++) begin
        weight_q[p] <= WEIGHT_W'(1);
        cap_q[p]    <= REG_CAP_W'(SHARED_POOL);
      end
      agent_part_q <= '0;
      io_part_q    <= '0;
      stash_cross_q <= '0;
    end else if (write_access) begin
      for (int p = 0; p < PARTITIONS; p++) begin
        if (write_weight_q && write_index_q == MAP_WORD_W'(p)) begin
          weight_q[p] <= apb_pwdata_i[WEIGHT_W-1:0];
        end
        if (write_cap_q && write_index_q == MAP_WORD_W'(p)) cap_q[p] <= apb_pwdata_i[REG_CAP_W-1:0];
      end
      for (int a = 0; a < AGENTS; a++) begin
        if (write_agent_map_q && int'(write_index_q) == a / MAP_AGENTS_PER_WORD) begin
          agent_part_q[a] <= apb_pwdata_i[(a%MAP_AGENTS_PER_WORD)*MAP_SLOT_W+:PART_W];
        end
      end
      if (write_io_map_q) begin
        for (int i = 0; i < IO_PORTS; i++) io_part_q[i] <= apb_pwdata_i[i*MAP_SLOT_W+:PART_W];
      end
      if (write_stash_cross_q) stash_cross_q <= apb_pwdata_i[PARTITIONS-1:0];
    end
  end

  assign part_weight_o = weight_q;
  assign part_cap_o    = cap_q;
  assign agent_part_o  = agent_part_q;
  assign io_part_o     = io_part_q;
  assign stash_cross_o = stash_cross_q;

  // COUNTERS
  // Counter c is partition c / 2, completions when c is even and wait cycles
  // when odd, which is also its word pair in the partition's block.
  logic [STAT_COUNTERS-1:0][OCCUPANCY_W-1:0] increment_q;
  logic [STAT_COUNTERS-1:0][      LOW_W-1:0] low_q;
  logic [STAT_COUNTERS-1:0][     HIGH_W-1:0] high_d;
  logic [STAT_COUNTERS-1:0][     HIGH_W-1:0] snapshot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      increment_q <= '0;
    end else begin
      for (int p = 0; p < PARTITIONS; p++) begin
        increment_q[2*p] <= OCCUPANCY_W'(done_valid_i && done_partition_i == PART_W'(p));
        increment_q[2*p+KIND_WAIT] <= part_occupancy_i[p];
      end
    end
  end

  for (genvar c = 0; c < STAT_COUNTERS; c++) begin : g_counter
    logic [ LOW_W-1:0] low_d;
    logic              carry_d;
    logic              carry_q;
    logic [HIGH_W-1:0] high_q;
    logic              capture;

    // The carry out of the low word is applied to the high half one cycle
    // later to keep each adder within a cycle. The count is therefore
    // {high_q + carry_q, low_q}, and high_d is its upper half.
    assign {carry_d, low_d} = {1'b0, low_q[c]} + (LOW_W + 1)'(increment_q[c]);
    assign high_d[c] = high_q + HIGH_W'(carry_q);
    assign capture = read_sample && !apb_pwrite_i && sel_counter
        && counter_index == STAT_W'(c) && !counter_high;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        low_q[c]      <= '0;
        carry_q       <= 1'b0;
        high_q        <= '0;
        snapshot_q[c] <= '0;
      end else begin
        low_q[c] <= low_d;
        carry_q  <= carry_d;
        high_q   <= high_d[c];
        if (capture) snapshot_q[c] <= high_d[c];
      end
    end

`ifndef SYNTHESIS
    logic [COUNTER_W-1:0] count;
    logic [COUNTER_W-1:0] count_past;

    assign count = {high_d[c], low_q[c]};
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) count_past <= '0;
      else count_past <= count + COUNTER_W'(increment_q[c]);
    end

    `RB_ASSERT(CounterAdvancesByIncrement, count == count_past)
    `RB_ASSERT_IMPL(CarryOnlyAfterWrap, carry_q, low_q[c] < LOW_W'(REQ_ENTRIES))
`endif
  end

  // STASH COUNTERS
  // Counter k * PARTITIONS + p is kind k of partition p, in address order.
  // Events are registered first, and the two drop sources may name one
  // partition in the same cycle, so the increment is up to two.
  logic [STASH_COUNTERS-1:0][1:0] stash_increment_q;
  logic [STASH_COUNTERS-1:0][STASH_W-1:0] stash_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stash_increment_q <= '0;
      stash_count_q     <= '0;
    end else begin
      for (int p = 0; p < PARTITIONS; p++) begin
        stash_increment_q[KIND_PLACED*PARTITIONS+p] <=
            2'(stash_placed_valid_i && stash_answer_part_i == PART_W'(p));
        stash_increment_q[KIND_DECLINED*PARTITIONS+p] <=
            2'(stash_declined_valid_i && stash_answer_part_i == PART_W'(p));
        stash_increment_q[KIND_DROPPED*PARTITIONS+p] <=
            2'(stash_dropped_valid_i[0] && stash_dropped_part_i[0] == PART_W'(p)) +
            2'(stash_dropped_valid_i[1] && stash_dropped_part_i[1] == PART_W'(p));
      end
      for (int c = 0; c < STASH_COUNTERS; c++) begin
        stash_count_q[c] <= stash_count_q[c] + STASH_W'(stash_increment_q[c]);
      end
    end
  end

  // BANDWIDTH REGULATORS
  rb_bw_ctrl_t [PARTITIONS-1:0] bw_ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < PARTITIONS; p++) begin
        bw_ctrl_q[p].enable <= 1'b0;
        bw_ctrl_q[p].rate   <= BW_RATE_RESET;
        bw_ctrl_q[p].burst  <= BW_BURST_RESET;
      end
    end else if (write_access && write_bw_ctrl_q) begin
      for (int p = 0; p < PARTITIONS; p++) begin
        if (write_index_q == MAP_WORD_W'(p)) begin
          bw_ctrl_q[p].enable <= apb_pwdata_i[BW_ENABLE];
          bw_ctrl_q[p].rate   <= apb_pwdata_i[BW_RATE_LSB+:BW_RATE_W];
          bw_ctrl_q[p].burst  <= apb_pwdata_i[BW_BURST_LSB+:BW_BURST_W];
        end
      end
    end
  end

  assign bw_ctrl_o = bw_ctrl_q;

  // READ MUX
  logic [APB_DATA_W-1:0] status_word;
  logic [APB_DATA_W-1:0] irq_enable_word;
  logic [APB_DATA_W-1:0] err_count_word;
  logic [APB_DATA_W-1:0] ecc_inject_word;
  logic [APB_DATA_W-1:0] scrub_ctrl_word;
  logic [APB_DATA_W-1:0] scrub_set_word;
  logic [APB_DATA_W-1:0] weight_word;
  logic [APB_DATA_W-1:0] cap_word;
  logic [APB_DATA_W-1:0] agent_map_word;
  logic [APB_DATA_W-1:0] io_map_word;
  logic [APB_DATA_W-1:0] counter_word;
  logic [APB_DATA_W-1:0] stash_cross_word;
  logic [APB_DATA_W-1:0] stash_placed_word;
  logic [APB_DATA_W-1:0] stash_declined_word;
  logic [APB_DATA_W-1:0] stash_dropped_word;
  logic [APB_DATA_W-1:0] bw_ctrl_word;

  always_comb begin
    status_word = '0;
    status_word[STATUS_SWEEP_DONE] = sweep_done_i;
    status_word[STATUS_IRQ] = irq_q;
    status_word[STATUS_SLICE_LSB+:SLICE_W] = slice_id_i;

    irq_enable_word = '0;
    irq_enable_word[CODE_HIGH:CODE_LOW] = irq_enable_q;

    err_count_word = '0;
    err_count_word[CODE_HIGH:CODE_LOW] = pending_q;
    err_count_word[ERR_COUNT_LSB+:ERR_COUNT_W] = err_count_q;

    ecc_inject_word = '0;
    ecc_inject_word[INJECT_ARM] = inject_arm_q;
    ecc_inject_word[INJECT_DOUBLE] = inject_double_q;
    ecc_inject_word[INJECT_WAY_LSB+:INJECT_WAY_W] = inject_way_q;
    ecc_inject_word[INJECT_BIT_LSB+:INJECT_BIT_W] = inject_bit_q;
    ecc_inject_word[INJECT_SET_LSB+:INJECT_SET_W] = inject_set_q;

    scrub_ctrl_word = '0;
    scrub_ctrl_word[SCRUB_ENABLE] = scrub_enable_q;

    scrub_set_word = '0;
    scrub_set_word[SCRUB_SET_FIELD_W-1:0] = SCRUB_SET_FIELD_W'(scrub_set_i);

    weight_word = APB_DATA_W'(weight_q[array_index]);
    cap_word = APB_DATA_W'(cap_q[array_index]);

    agent_map_word = '0;
    for (int a = 0; a < AGENTS; a++) begin
      if (int'(map_index) == a / MAP_AGENTS_PER_WORD) begin
        agent_map_word[(a%MAP_AGENTS_PER_WORD)*MAP_SLOT_W+:PART_W] = agent_part_q[a];
      end
    end

    io_map_word = '0;
    for (int i = 0; i < IO_PORTS; i++) io_map_word[i*MAP_SLOT_W+:PART_W] = io_part_q[i];

    counter_word = counter_high ? APB_DATA_W'(snapshot_q[counter_index]) : low_q[counter_index];

    stash_cross_word = APB_DATA_W'(stash_cross_q);
    stash_placed_word = stash_count_q[KIND_PLACED*PARTITIONS+int'(array_index)];
    stash_declined_word = stash_count_q[KIND_DECLINED*PARTITIONS+int'(array_index)];
    stash_dropped_word = stash_count_q[KIND_DROPPED*PARTITIONS+int'(array_index)];

    bw_ctrl_word = '0;
    bw_ctrl_word[BW_ENABLE] = bw_ctrl_q[array_index].enable;
    bw_ctrl_word[BW_RATE_LSB+:BW_RATE_W] = bw_ctrl_q[array_index].rate;
    bw_ctrl_word[BW_BURST_LSB+:BW_BURST_W] = bw_ctrl_q[array_index].burst;
  end

  assign read_value = ({APB_DATA_W{sel_status}} & status_word)
      | ({APB_DATA_W{sel_irq_enable}} & irq_enable_word)
      | ({APB_DATA_W{sel_err_first}} & err_first_q)
      | ({APB_DATA_W{sel_err_info}} & err_latest_q)
      | ({APB_DATA_W{sel_err_count}} & err_count_word)
      | ({APB_DATA_W{sel_ecc_inject}} & ecc_inject_word)
      | ({APB_DATA_W{sel_scrub_ctrl}} & scrub_ctrl_word)
      | ({APB_DATA_W{sel_scrub_interval}} & APB_DATA_W'(scrub_interval_q))
      | ({APB_DATA_W{sel_scrub_set}} & scrub_set_word)
      | ({APB_DATA_W{sel_scrub_passes}} & APB_DATA_W'(scrub_passes_i))
      | ({APB_DATA_W{sel_weight}} & weight_word)
      | ({APB_DATA_W{sel_cap}} & cap_word)
      | ({APB_DATA_W{sel_agent_map}} & agent_map_word)
      | ({APB_DATA_W{sel_io_map}} & io_map_word)
      | ({APB_DATA_W{sel_counter}} & counter_word)
      | ({APB_DATA_W{sel_stash_cross}} & stash_cross_word)
      | ({APB_DATA_W{sel_stash_placed}} & stash_placed_word)
      | ({APB_DATA_W{sel_stash_declined}} & stash_declined_word)
      | ({APB_DATA_W{sel_stash_dropped}} & stash_dropped_word)
      | ({APB_DATA_W{sel_bw_ctrl}} & bw_ctrl_word)
      | ({APB_DATA_W{sel_bw_reads}} & bw_reads_i[array_index])
      | ({APB_DATA_W{sel_bw_writes}} & bw_writes_i[array_index])
      | ({APB_DATA_W{sel_bw_throttled}} & bw_throttled_i[array_index]);

  // APB HANDSHAKE
  `RB_ASSERT_KNOWN(ApbControlKnown, {apb_psel_i, apb_penable_i})
  `RB_ASSERT_IMPL(ApbAddressKnown, apb_psel_i, !$isunknown({apb_paddr_i, apb_pwrite_i}))
  `RB_ASSERT_IMPL(ApbEnableNeedsSelect, apb_penable_i, apb_psel_i)
  `RB_ASSERT_NEXT(ApbSetupThenAccess, apb_psel_i && !apb_penable_i, apb_psel_i && apb_penable_i)
  `RB_ASSERT_NEXT(ApbRequestStable, apb_psel_i && !apb_penable_i, $stable(apb_paddr_i) && $stable
                  (apb_pwrite_i) && (!apb_pwrite_i || $stable(apb_pwdata_i)))
  `RB_ASSERT_NEXT(ApbAccessEnds, access_done, !apb_penable_i)
  `RB_ASSERT_IMPL(ApbNoWaitState, apb_psel_i && apb_penable_i, apb_pready_o)
  `RB_ASSERT_IMPL(ApbErrorInAccess, apb_pslverr_o, apb_psel_i && apb_penable_i)

  // ERROR LOG INVARIANTS
  `RB_ASSERT_KNOWN(ErrValidKnown, err_valid_i)
  for (genvar s = 0; s < ERR_SOURCES; s++) begin : g_err_check
    `RB_ASSERT_IMPL(ErrCodeDefined, err_valid_i[s],
                    err_i[s].code >= ERR_ECC_CORRECTED && err_i[s].code <= ERR_BAD_STASH)
  end
  `RB_ASSERT(OneErrorPicked, $onehot0(err_wins) && (|err_wins == |err_valid_q))
  `RB_ASSERT_IMPL(EmptyLogReadsZero, err_count_q == '0, err_first_q == '0 && err_latest_q == '0)
  `RB_ASSERT_IMPL(FirstSetWhileCounted, err_count_q != '0, err_first_q.code != ERR_NONE)
  `RB_ASSERT(IrqFollowsPending, irq_q == |(pending_q & irq_enable_q))
  `RB_ASSERT_IMPL(InjectDoneWhileArmed, ecc_inject_done_i, inject_arm_q)

  // SCRUBBER
  `RB_ASSERT_KNOWN(ScrubValuesKnown, {scrub_set_i, scrub_passes_i})
  `RB_ASSERT_IMPL(IntervalWriteAfterAccess, scrub_interval_write_o,
                  $past(write_access && write_scrub_interval_q))

  // COUNTER INPUTS
  `RB_ASSERT_KNOWN(DoneValidKnown, done_valid_i)
  `RB_ASSERT_IMPL(DonePartitionKnown, done_valid_i, !$isunknown(done_partition_i))
  `RB_ASSERT_KNOWN(OccupancyKnown, part_occupancy_i)

  // STASH EVENT INPUTS
  // One offer answer per cycle, so an answer is placed or declined, never both.
  `RB_ASSERT_KNOWN(StashEventsKnown, {stash_placed_valid_i, stash_declined_valid_i,
                                      stash_dropped_valid_i})
  `RB_ASSERT(OneStashAnswer, !(stash_placed_valid_i && stash_declined_valid_i))
  `RB_ASSERT_IMPL(StashAnswerPartitionKnown, stash_placed_valid_i || stash_declined_valid_i,
                  !$isunknown(stash_answer_part_i))
  `RB_ASSERT_IMPL(StashDropPartitionKnown, stash_dropped_valid_i[0], !$isunknown
                  (stash_dropped_part_i[0]))
  `RB_ASSERT_IMPL(StashFailPartitionKnown, stash_dropped_valid_i[1], !$isunknown
                  (stash_dropped_part_i[1]))

  // REGULATOR COUNTERS
  `RB_ASSERT_KNOWN(RegulatorCountersKnown, {bw_reads_i, bw_writes_i, bw_throttled_i})

`ifndef SYNTHESIS
  int occupancy_total;

  always_comb begin
    occupancy_total = 0;
    for (int p = 0; p < PARTITIONS; p++) occupancy_total += int'(part_occupancy_i[p]);
  end

  `RB_ASSERT(OccupancyWithinBuffer, occupancy_total <= REQ_ENTRIES)
`endif

endmodule
