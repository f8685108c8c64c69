// ============================================================================
// shn_llc_trk_age_prop.sv : tracker age order and issue pick proof
// ============================================================================

module shn_llc_trk_age_prop #(
    parameter NUM_TRACKERS = 8
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            alloc,
    input wire [$clog2(NUM_TRACKERS)-1:0] alloc_idx,
    input wire [        NUM_TRACKERS-1:0] release_vec,
    input wire                            enable,
    input wire [        NUM_TRACKERS-1:0] cand_pass,
    input wire [        NUM_TRACKERS-1:0] cand_replay,
    input wire [        NUM_TRACKERS-1:0] cand_new,
    input wire                            mark,
    input wire [$clog2(NUM_TRACKERS)-1:0] look_idx
);

  localparam NT = NUM_TRACKERS;
  localparam TRK_W = $clog2(NUM_TRACKERS);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Tracker entries
  // ---------------------------------------------------------------------------
  // An entry is allocated only while free and may be released in any cycle,
  // including the cycle in which another entry is allocated. Only valid
  // entries are candidates.

  reg  [NT-1:0] valid_q;
  wire [NT-1:0] iss_sel;
  wire [NT-1:0] look_older;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {NT{1'b0}};
    end else begin
      valid_q <= (valid_q & ~release_vec) | ({{(NT - 1) {1'b0}}, alloc} << alloc_idx);
    end
  end

  always @(*) begin
    assume (!alloc || !valid_q[alloc_idx]);
    assume (((cand_pass | cand_replay | cand_new) & ~valid_q) == {NT{1'b0}});
  end

  shn_llc_trk_age #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc      (alloc),
      .alloc_idx  (alloc_idx),
      .valid_vec  (valid_q),
      .enable     (enable),
      .cand_pass  (cand_pass),
      .cand_replay(cand_replay),
      .cand_new   (cand_new),
      .iss_sel    (iss_sel),
      .look_idx   (look_idx),
      .look_older (look_older)
  );

  // ---------------------------------------------------------------------------
  // Symbolic pair
  // ---------------------------------------------------------------------------
  // Two allocations picked by mark, first_q before second_q, followed while
  // both entries stay valid.

  reg  [TRK_W-1:0] first_q;
  reg  [TRK_W-1:0] second_q;
  reg  [      1:0] picked_q;

  wire             first_live = (picked_q != 2'd0) && valid_q[first_q];
  wire             pair_live = (picked_q == 2'd2) && valid_q[first_q] && valid_q[second_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked_q <= 2'd0;
      first_q  <= {TRK_W{1'b0}};
      second_q <= {TRK_W{1'b0}};
    end else if (picked_q == 2'd0) begin
      if (alloc && mark) begin
        picked_q <= 2'd1;
        first_q  <= alloc_idx;
      end
    end else if (picked_q == 2'd1) begin
      if (!valid_q[first_q] || release_vec[first_q]) begin
        picked_q <= 2'd0;
      end else if (alloc && mark) begin
        picked_q <= 2'd2;
        second_q <= alloc_idx;
      end
    end else if (release_vec[first_q] || release_vec[second_q]) begin
      picked_q <= 2'd0;
    end
  end

  // ---------------------------------------------------------------------------
  // Order over the valid entries
  // ---------------------------------------------------------------------------

  reg     total_ok;
  reg     transitive_ok;
  integer i;
  integer j;
  integer k;

  always @(*) begin
    total_ok      = 1'b1;
    transitive_ok = 1'b1;
    for (i = 0; i < NT; i = i + 1) begin
      for (j = 0; j < NT; j = j + 1) begin
        if (valid_q[i] && valid_q[j]) begin
          if (i == j) begin
            total_ok = total_ok && !u_dut.older_q[i][j];
          end else begin
            total_ok = total_ok && (u_dut.older_q[i][j] != u_dut.older_q[j][i]);
          end
          for (k = 0; k < NT; k = k + 1) begin
            if (valid_q[k] && u_dut.older_q[i][j] && u_dut.older_q[j][k]) begin
              transitive_ok = transitive_ok && u_dut.older_q[i][k];
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue pick
  // ---------------------------------------------------------------------------

  wire [NT-1:0] winners = (cand_pass != 0) ? cand_pass : (cand_replay != 0) ? cand_replay : cand_new;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  a_total :
  assert property (@(posedge clk) !rst_n || total_ok);

  a_transitive :
  assert property (@(posedge clk) !rst_n || transitive_ok);

  a_alloc_order :
  assert property (@(posedge clk) !rst_n || !pair_live ||
      (u_dut.older_q[second_q][first_q] && !u_dut.older_q[first_q][second_q]));

  a_look_order :
  assert property (@(posedge clk) !rst_n || !pair_live ||
      ((look_idx != second_q || look_older[first_q]) && (look_idx != first_q || !look_older[second_q])));

  a_one_pick :
  assert property (@(posedge clk) !rst_n || (iss_sel & (iss_sel - 1'b1)) == {NT{1'b0}});

  a_pick_when_able :
  assert property (@(posedge clk) !rst_n || (iss_sel != 0) == (enable && winners != 0));

  a_pick_in_class :
  assert property (@(posedge clk) !rst_n || (iss_sel & ~winners) == {NT{1'b0}});

  a_oldest_first :
  assert property (@(posedge clk) !rst_n || !pair_live || !winners[first_q] || !iss_sel[second_q]);

endmodule
