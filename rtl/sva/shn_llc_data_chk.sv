// ============================================================================
// shn_llc_data_chk.sv : data unit queue, ordering and forwarding checks
// ============================================================================

module shn_llc_data_chk #(
    parameter NUM_SETS   = 512,
    parameter NUM_WAYS   = 16,
    parameter LINE_BYTES = 64,
    parameter DP_TAG_W   = 8
) (
    input wire                clk,
    input wire                rst_n,
    input wire                dp_cmd_valid,
    input wire [         1:0] dp_cmd_op,
    input wire [DP_TAG_W-1:0] dp_cmd_tag,
    input wire                dp_room,
    input wire                dp_res_valid,
    input wire [DP_TAG_W-1:0] dp_res_tag,
    input wire [         4:0] rob_count_q,
    input wire                retire
);

  /* verilator lint_off UNUSEDPARAM */
  `include "shn_data.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANK_ROWS = NUM_SETS * NUM_WAYS * LINE_BYTES / 128;
  localparam ROW_AW = $clog2(BANK_ROWS);
  localparam RESULT_BOUND = 8 * (DP_QUEUE_DEPTH + 4);

  // Concurrent checks are disabled through a flop cleared by the reset, so
  // the reset net itself is only used asynchronously. They start one cycle
  // after reset is released.
  logic checks_on;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on <= 1'b0;
    else checks_on <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Command rules
  // ---------------------------------------------------------------------------
  int unsigned room_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) room_age <= DP_ROOM_LAG + 1;
    else if (dp_room) room_age <= 0;
    else if (room_age <= DP_ROOM_LAG) room_age <= room_age + 1;
  end

  a_room_honoured :
  assert property (@(posedge clk) disable iff (!checks_on)
      dp_cmd_valid |-> (dp_room || room_age < DP_ROOM_LAG))
  else $error("data command more than %0d cycles after dp_room fell", DP_ROOM_LAG);

  a_cmd_op_legal :
  assert property (@(posedge clk) disable iff (!checks_on)
      dp_cmd_valid |-> (dp_cmd_op == DOP_READ || dp_cmd_op == DOP_WRITE || dp_cmd_op == DOP_AMO))
  else $error("data command with undefined op %0d", dp_cmd_op);

  // ---------------------------------------------------------------------------
  // One result per command, in command order, within a bound
  // ---------------------------------------------------------------------------
  logic            [DP_TAG_W-1:0] tag_queue [$];
  longint unsigned                time_queue[$];
  longint unsigned                cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_queue.delete();
      time_queue.delete();
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (dp_res_valid) begin
        a_result_expected :
        assert (tag_queue.size() != 0)
        else $error("data result with no command outstanding");
        if (tag_queue.size() != 0) begin
          a_result_order :
          assert (tag_queue[0] == dp_res_tag)
          else $error("data result tag %0h, oldest command tag %0h", dp_res_tag, tag_queue[0]);
          void'(tag_queue.pop_front());
          void'(time_queue.pop_front());
        end
      end
      if (dp_cmd_valid) begin
        tag_queue.push_back(dp_cmd_tag);
        time_queue.push_back(cycle);
      end
      if (time_queue.size() != 0) begin
        a_result_bound :
        assert (cycle - time_queue[0] < RESULT_BOUND)
        else $error("data command outstanding for %0d cycles", cycle - time_queue[0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result buffer
  // ---------------------------------------------------------------------------
  a_rob_bounded :
  assert property (@(posedge clk) disable iff (!checks_on) rob_count_q <= DP_ROB_DEPTH)
  else $error("data result buffer overflow");

  a_rob_no_overrun :
  assert property (@(posedge clk) disable iff (!checks_on)
      dp_cmd_valid |-> (rob_count_q < DP_ROB_DEPTH || retire))
  else $error("data command with the result buffer full");

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  genvar bank;
  generate
    for (bank = 0; bank < DP_NUM_BANKS; bank = bank + 1) begin : g_bank_chk
      wire              push = g_bank[bank].u_bank.bk_push;
      wire [       3:0] count = 4'(g_bank[bank].u_bank.count_q);
      wire [       3:0] pending = 4'(g_bank[bank].u_bank.pending_q);
      wire              issue = g_bank[bank].u_bank.issue;
      wire              s2_valid = g_bank[bank].u_bank.s2_valid_q;
      wire              s3_write = g_bank[bank].u_bank.s3_write_q;
      wire [ROW_AW-1:0] s3_row = g_bank[bank].u_bank.s3_row_q;
      wire [     255:0] s3_data = g_bank[bank].u_bank.s3_data_q;
      wire [ROW_AW-1:0] s2_row = g_bank[bank].u_bank.q_row[g_bank[bank].u_bank.s2_ptr_q];
      wire [     255:0] s2_old = g_bank[bank].u_bank.old_data;

      a_queue_bounded :
      assert property (@(posedge clk) disable iff (!checks_on)
          count <= DP_QUEUE_DEPTH && pending <= count)
      else $error("bank %0d queue count %0d pending %0d", bank, count, pending);

      a_queue_no_overrun :
      assert property (@(posedge clk) disable iff (!checks_on)
          push |-> (count < DP_QUEUE_DEPTH || s2_valid))
      else $error("bank %0d queue push while full", bank);

      a_port_single :
      assert property (@(posedge clk) disable iff (!checks_on) !(issue && s3_write))
      else $error("bank %0d read and write in one cycle", bank);

      a_queue_progress :
      assert property (@(posedge clk) disable iff (!checks_on) (pending != 0) |-> ##[0:3] issue)
      else $error("bank %0d queue head stalled", bank);

      // B3: an operation in S2 read its row two cycles ago. Every write to that
      // row since then must show in the value it merges with, newest first.
      logic [255:0] last_data[BANK_ROWS];
      longint unsigned last_time[BANK_ROWS];
      bit last_seen[BANK_ROWS];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int row = 0; row < BANK_ROWS; row++) last_seen[row] <= 1'b0;
        end else begin
          if (s2_valid) begin
            if (s3_write && s3_row == s2_row) begin
              a_b3_forward_s3 :
              assert (s2_old == s3_data)
              else $error("bank %0d row %0h missed the write in S3", bank, s2_row);
            end else if (last_seen[s2_row] && last_time[s2_row] + 1 >= cycle) begin
              a_b3_forward_last :
              assert (s2_old == last_data[s2_row])
              else $error("bank %0d row %0h missed the write one cycle back", bank, s2_row);
            end
          end
          if (s3_write) begin
            last_data[s3_row] <= s3_data;
            last_time[s3_row] <= cycle;
            last_seen[s3_row] <= 1'b1;
          end
        end
      end
    end
  endgenerate

endmodule

bind shn_llc_data shn_llc_data_chk #(
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .LINE_BYTES(LINE_BYTES),
    .DP_TAG_W  (DP_TAG_W)
) u_shn_llc_data_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .dp_cmd_valid(dp_cmd_valid),
    .dp_cmd_op   (dp_cmd_op),
    .dp_cmd_tag  (dp_cmd_tag),
    .dp_room     (dp_room),
    .dp_res_valid(dp_res_valid),
    .dp_res_tag  (dp_res_tag),
    .rob_count_q (5'(rob_count_q)),
    .retire      (retire)
);
