// Free line slots of an I/O port, with the next slot picked a cycle ahead.
`include "rb_assert.svh"

module rb_io_slot_pool #(
    parameter int IO_SLOTS = 128,
    parameter int SLOT_W   = 7
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                alloc_i,       // the picked slot is taken
    input  logic [IO_SLOTS-1:0] freed_i,
    output logic [  SLOT_W-1:0] pick_o,
    output logic                pick_valid_o,
    output logic [IO_SLOTS-1:0] taken_o,
    output logic [IO_SLOTS-1:0] free_o
);

  function automatic logic [IO_SLOTS-1:0] lowest(logic [IO_SLOTS-1:0] bits);
    logic [IO_SLOTS-1:0] below;
    below = bits << 1;
    for (int shift = 1; shift < IO_SLOTS; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return bits & ~below;
  endfunction

  function automatic logic [SLOT_W-1:0] encode(logic [IO_SLOTS-1:0] onehot);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int i = 0; i < IO_SLOTS; i++) begin
      if (onehot[i]) index = index | SLOT_W'(i);
    end
    return index;
  endfunction

  function automatic logic [IO_SLOTS-1:0] decode(logic [SLOT_W-1:0] slot);
    return IO_SLOTS'(1) << slot;
  endfunction

  // FREE SET AND PICK
  // Frees reach the pool a cycle late, which keeps the pick out of the
  // retire paths.
  logic [IO_SLOTS-1:0] free_q;
  logic [IO_SLOTS-1:0] freed_q;
  logic [IO_SLOTS-1:0] after_take;
  logic [IO_SLOTS-1:0] after_wait;
  logic [  SLOT_W-1:0] pick_q;
  logic                pick_valid_q;

  assign taken_o    = alloc_i ? decode(pick_q) : '0;
  assign after_take = lowest((free_q & ~decode(pick_q)) | freed_q);
  assign after_wait = lowest(free_q | freed_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '1;
      freed_q      <= '0;
      pick_q       <= '0;
      pick_valid_q <= 1'b1;
    end else begin
      free_q  <= (free_q & ~taken_o) | freed_q;
      freed_q <= freed_i;
      if (alloc_i) begin
        pick_q       <= encode(after_take);
        pick_valid_q <= (after_take != '0);
      end else if (!pick_valid_q) begin
        pick_q       <= encode(after_wait);
        pick_valid_q <= (after_wait != '0);
      end
    end
  end

  assign pick_o       = pick_q;
  assign pick_valid_o = pick_valid_q;
  assign free_o       = free_q;

  // CHECKS
  `RB_ASSERT(SlotWidthMatches, SLOT_W == ((IO_SLOTS > 1) ? $clog2(IO_SLOTS) : 1))
  `RB_ASSERT_IMPL(AllocHasPick, alloc_i, pick_valid_q && free_q[pick_q])
  `RB_ASSERT(FreesAreBusy, (freed_i & free_q) == '0)

endmodule
