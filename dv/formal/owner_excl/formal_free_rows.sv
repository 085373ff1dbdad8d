// Filter bank and write queue stand-ins whose rows are chosen by the prover each cycle.

module rb_filter_bank
  import rb_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              read_i,
    input  logic [ ROW_W-1:0] read_row_i,
    input  logic              write_i,
    input  logic [ ROW_W-1:0] write_row_i,
    input  logic [FROW_W-1:0] write_data_i,
    output logic [FROW_W-1:0] read_data_o
);

  (* anyseq *) logic [FROW_W-1:0] row;

  assign read_data_o = row;

endmodule

module rb_filter_wq
  import rb_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                insert_valid_i,
    input  logic [       SET_W-1:0]             insert_set_i,
    input  logic [      FROW_W-1:0]             insert_row_i,
    input  logic [       SET_W-1:0]             lookup_set_i,
    output logic                                lookup_hit_o,
    output logic [      FROW_W-1:0]             lookup_row_o,
    input  logic                                read_valid_i,
    input  logic [      BANK_W-1:0]             read_bank_i,
    output logic [FILTER_BANKS-1:0]             drain_valid_o,
    output logic [FILTER_BANKS-1:0][ ROW_W-1:0] drain_row_o,
    output logic [FILTER_BANKS-1:0][FROW_W-1:0] drain_data_o,
    output logic                                full_next_o
);

  (* anyseq *) logic full_next;
  (* anyseq *) logic lookup_hit;
  (* anyseq *) logic [FROW_W-1:0] lookup_row;

  assign lookup_hit_o  = lookup_hit;
  assign lookup_row_o  = lookup_row;
  assign drain_valid_o = '0;
  assign drain_row_o   = '0;
  assign drain_data_o  = '0;
  assign full_next_o   = full_next;

endmodule
