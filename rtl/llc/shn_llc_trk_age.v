// ============================================================================
// shn_llc_trk_age.v : tracker age matrix and oldest-first issue pick
// ============================================================================

module shn_llc_trk_age #(
    parameter NUM_TRACKERS = 48
) (
    clk,
    rst_n,
    alloc,
    alloc_idx,
    valid_vec,
    enable,
    cand_pass,
    cand_replay,
    cand_new,
    iss_sel,
    look_idx,
    look_older,
    older_all
);

  localparam NT = NUM_TRACKERS;
  localparam TRK_W = $clog2(NUM_TRACKERS);

  `include "shn_age.vh"

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire alloc;
  input wire [TRK_W-1:0] alloc_idx;
  input wire [NT-1:0] valid_vec;
  input wire enable;
  input wire [NT-1:0] cand_pass;
  input wire [NT-1:0] cand_replay;
  input wire [NT-1:0] cand_new;
  output reg [NT-1:0] iss_sel;
  input wire [TRK_W-1:0] look_idx;
  output wire [NT-1:0] look_older;
  output wire [NT*NT-1:0] older_all;

  // ---------------------------------------------------------------------------
  // Age matrix
  // ---------------------------------------------------------------------------
  // Row i has bit j set when entry j is older than entry i. A new entry is
  // younger than every valid entry and older than none.

  reg [NT-1:0] older_q[0:NT-1];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NT; i = i + 1) begin
        older_q[i] <= {NT{1'b0}};
      end
    end else if (alloc) begin
      for (i = 0; i < NT; i = i + 1) begin
        older_q[i][alloc_idx] <= 1'b0;
      end
      older_q[alloc_idx] <= valid_vec;
    end
  end

  // entries older than the request in the hold lookup
  assign look_older = older_q[look_idx];

  // every row, for the issue pick and the room waiter wake-up
  genvar row;
  generate
    for (row = 0; row < NT; row = row + 1) begin : g_row
      assign older_all[row*NT+:NT] = older_q[row];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Oldest candidate per class
  // ---------------------------------------------------------------------------
  // Commit and install passes first, then replays, then new requests.

  wire [NT-1:0] old_pass = shn_age_oldest(cand_pass, older_all);
  wire [NT-1:0] old_replay = shn_age_oldest(cand_replay, older_all);
  wire [NT-1:0] old_new = shn_age_oldest(cand_new, older_all);

  always @(*) begin
    if (!enable) begin
      iss_sel = {NT{1'b0}};
    end else if (cand_pass != {NT{1'b0}}) begin
      iss_sel = old_pass;
    end else if (cand_replay != {NT{1'b0}}) begin
      iss_sel = old_replay;
    end else begin
      iss_sel = old_new;
    end
  end

endmodule
