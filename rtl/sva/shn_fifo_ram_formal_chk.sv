// ============================================================================
// shn_fifo_ram_formal_chk.sv : RAM FIFO order and loss checks
// ============================================================================

module shn_fifo_ram_formal_chk #(
    parameter DEPTH = 8,
    parameter WIDTH = 8,
    parameter CNT_W = $clog2(DEPTH + 1)
) (
    input wire             clk,
    input wire             rst_n,
    input wire             push,
    input wire [WIDTH-1:0] push_data,
    input wire             pop,
    input wire [WIDTH-1:0] pop_data,
    input wire             empty,
    input wire [CNT_W-1:0] count
);

  // ---------------------------------------------------------------------------
  // Reference queue
  // ---------------------------------------------------------------------------
  // Push and pop are taken ungated, as the FIFO takes them.

  logic [WIDTH-1:0] model_q[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (pop && model_q.size() != 0) begin
        void'(model_q.pop_front());
      end
      if (push) begin
        model_q.push_back(push_data);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  a_model_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == model_q.size())
  else $error("shn_fifo_ram: count %0d, %0d entries expected", count, model_q.size());

  a_head_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !empty |-> (model_q.size() != 0 && pop_data == model_q[0]))
  else $error("shn_fifo_ram: head entry lost, duplicated or out of order");

endmodule

bind shn_fifo_ram shn_fifo_ram_formal_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .CNT_W(CNT_W)
) u_fifo_ram_formal_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .pop_data (pop_data),
    .empty    (empty),
    .count    (count)
);
