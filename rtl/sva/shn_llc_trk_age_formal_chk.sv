// ============================================================================
// shn_llc_trk_age_formal_chk.sv : tracker age order checks
// ============================================================================

module shn_llc_trk_age_formal_chk #(
    parameter NUM_TRACKERS = 48
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            alloc,
    input wire [$clog2(NUM_TRACKERS)-1:0] alloc_idx,
    input wire [        NUM_TRACKERS-1:0] valid_vec,
    input wire                            enable,
    input wire [        NUM_TRACKERS-1:0] cand_pass,
    input wire [        NUM_TRACKERS-1:0] cand_replay,
    input wire [        NUM_TRACKERS-1:0] cand_new,
    input wire [        NUM_TRACKERS-1:0] iss_sel,
    input wire [        NUM_TRACKERS-1:0] older      [NUM_TRACKERS]
);

  localparam NT = NUM_TRACKERS;

  // ---------------------------------------------------------------------------
  // Allocation order
  // ---------------------------------------------------------------------------

  longint stamp[NT];
  longint next_stamp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_stamp <= 0;
      for (int i = 0; i < NT; i++) begin
        stamp[i] <= 0;
      end
    end else if (alloc) begin
      stamp[alloc_idx] <= next_stamp;
      next_stamp       <= next_stamp + 1;
    end
  end

  logic order_ok;
  logic pick_ok;
  wire [NT-1:0] winners = (cand_pass != '0) ? cand_pass : (cand_replay != '0) ? cand_replay : cand_new;

  always_comb begin
    order_ok = 1'b1;
    pick_ok  = 1'b1;
    for (int i = 0; i < NT; i++) begin
      for (int j = 0; j < NT; j++) begin
        if (valid_vec[i] && valid_vec[j] && i != j) begin
          if (older[i][j] != (stamp[j] < stamp[i])) begin
            order_ok = 1'b0;
          end
          if (iss_sel[i] && winners[j] && stamp[j] < stamp[i]) begin
            pick_ok = 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  a_alloc_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok)
  else $error("trk_age: age matrix disagrees with allocation order");

  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(iss_sel))
  else $error("trk_age: more than one entry picked");

  a_pick_when_able :
  assert property (@(posedge clk) disable iff (!rst_n) (iss_sel != '0) == (enable && winners != '0))
  else $error("trk_age: pick missing or without a candidate");

  a_pick_in_class :
  assert property (@(posedge clk) disable iff (!rst_n) (iss_sel & ~winners) == '0)
  else $error("trk_age: pick outside the first candidate class");

  a_oldest_first :
  assert property (@(posedge clk) disable iff (!rst_n) pick_ok)
  else $error("trk_age: an older candidate of the class was passed over");

endmodule

bind shn_llc_trk_age shn_llc_trk_age_formal_chk #(
    .NUM_TRACKERS(NUM_TRACKERS)
) u_trk_age_formal_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc      (alloc),
    .alloc_idx  (alloc_idx),
    .valid_vec  (valid_vec),
    .enable     (enable),
    .cand_pass  (cand_pass),
    .cand_replay(cand_replay),
    .cand_new   (cand_new),
    .iss_sel    (iss_sel),
    .older      (older_q)
);
