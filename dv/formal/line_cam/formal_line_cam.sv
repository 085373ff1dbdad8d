// Proof harness for the line CAM: F2 reports exactly the owner of the line seen in F1.
module formal_line_cam
  import rb_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [LINE_W-1:0]             lookup_line_i,
    input logic [ HTIDS-1:0]             entry_valid_i,
    input logic [ HTIDS-1:0][LINE_W-1:0] entry_line_i,
    input logic                          check_i
);

  logic              hit;
  logic [HTID_W-1:0] index;

  rb_line_cam u_cam (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lookup_line_i(lookup_line_i),
      .entry_valid_i(entry_valid_i),
      .entry_line_i (entry_line_i),
      .check_i      (check_i),
      .hit_o        (hit),
      .index_o      (index)
  );

  // RESET
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_ni);
  end

  // REFERENCE
  // The owners of the looked-up line in the last F1 cycle, compared apart.
  logic [HTIDS-1:0] owners;
  logic [HTIDS-1:0] owners_q;
  logic             compared_q;

  always_comb begin
    for (int i = 0; i < HTIDS; i++)
    owners[i] = entry_valid_i[i] && entry_line_i[i] == lookup_line_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) compared_q <= 1'b0;
    else compared_q <= 1'b1;
  end

  always_ff @(posedge clk_i) owners_q <= owners;

  // PROPERTIES
  // Every owner of the line is found, and the index names it when it is the
  // only one. Two owners of one line are the ownership fault that the CAM's
  // own assertion reports.
  always_comb begin
    if (rst_ni && compared_q) begin
      assert (hit == (owners_q != '0));
      if ($countones(owners_q) == 1) begin
        assert (32'(index) < HTIDS);
        assert (owners_q[index]);
      end
      if (check_i) assert (($countones(u_cam.match_q) <= 1) == ($countones(owners_q) <= 1));
    end
  end

  // COVERS
  always_comb begin
    if (rst_ni && compared_q) begin
      cover (check_i && hit && 32'(index) == HTIDS - 1);
      cover (check_i && $countones(owners_q) == 2);
    end
  end

endmodule
