// ============================================================================
// shn_llc_regs_chk.sv : APB protocol and interrupt checks
// ============================================================================

module shn_llc_regs_chk #(
    parameter NUM_SLICES = 8,
    parameter IRQ_BITS   = 8,
    parameter DONE_BIT   = 6,
    parameter ADDR_W     = 12
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  apb_psel,
    input wire                  apb_penable,
    input wire                  apb_pwrite,
    input wire [    ADDR_W-1:0] apb_paddr,
    input wire [          31:0] apb_pwdata,
    input wire [           3:0] apb_pstrb,
    input wire [          31:0] apb_prdata,
    input wire                  apb_pready,
    input wire                  apb_pslverr,
    input wire                  irq,
    input wire [NUM_SLICES-1:0] init_done,
    input wire [  IRQ_BITS-1:0] irq_status_q,
    input wire [  IRQ_BITS-1:0] irq_enable_q,
    input wire [  IRQ_BITS-1:0] irq_event,
    input wire [NUM_SLICES-1:0] mt_start,
    input wire [NUM_SLICES-1:0] mt_done,
    input wire [NUM_SLICES-1:0] maint_pend_q,
    input wire                  maint_busy_q,
    input wire                  maint_done_q,
    input wire                  cmd_accept
);

  reg armed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
    end
  end

  wire setup = apb_psel && !apb_penable;
  wire waiting = apb_psel && apb_penable && !apb_pready;
  wire done = apb_psel && apb_penable && apb_pready;
  wire [ADDR_W+36:0] request = {apb_paddr, apb_pwrite, apb_pwdata, apb_pstrb};

  // ---------------------------------------------------------------------------
  // Requester rules
  // ---------------------------------------------------------------------------

  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel)
  else $error("apb: PENABLE without PSEL");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> apb_psel && apb_penable)
  else $error("apb: setup phase not followed by an access phase");

  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> $stable(request))
  else $error("apb: request changed between setup and access");

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting |=> apb_psel && apb_penable && $stable(
      request
  ))
  else $error("apb: request changed or dropped while PREADY was low");

  a_read_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !apb_pwrite |-> apb_pstrb == 4'b0000)
  else $error("apb: PSTRB set on a read");

  // ---------------------------------------------------------------------------
  // Completer rules
  // ---------------------------------------------------------------------------

  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> $past(&init_done))
  else $error("apb: PREADY before every slice finished its tag walk");

  a_slverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> done)
  else $error("apb: PSLVERR outside a completing access");

  a_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) done && !apb_pwrite |-> !$isunknown(
      apb_prdata
  ))
  else $error("apb: unknown read data");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({apb_pready, apb_pslverr, irq}))
  else $error("apb: unknown PREADY, PSLVERR or irq");

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> irq == $past(
      |(irq_status_q & irq_enable_q)
  ))
  else $error("regs: irq differs from the enabled status bits");

  genvar b;
  generate
    for (b = 0; b < IRQ_BITS; b = b + 1) begin : g_irq
      a_status_set_by_event :
      assert property (@(posedge clk) disable iff (!rst_n) armed_q && irq_status_q[b] && !$past(
          irq_status_q[b]
      ) |-> $past(
          irq_event[b]
      ))
      else $error("regs: IRQ_STATUS bit %0d set without an event", b);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Maintenance command
  // ---------------------------------------------------------------------------

  a_maint_start_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) mt_start != {NUM_SLICES{1'b0}} |-> $past(
      cmd_accept
  ))
  else $error("regs: maintenance start without an accepted go write");

  a_maint_accept_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_accept |-> !maint_busy_q)
  else $error("regs: go write accepted while a command runs");

  a_maint_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mt_done & ~maint_pend_q) == {NUM_SLICES{1'b0}})
  else $error("regs: slice reported done for a command it was not given");

  a_maint_pending_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_pend_q != {NUM_SLICES{1'b0}} |-> maint_busy_q)
  else $error("regs: slice pending while MAINT_STATUS busy is clear");

  a_maint_busy_xor_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(maint_busy_q && maint_done_q))
  else $error("regs: MAINT_STATUS busy and done both set");

  a_maint_irq_on_done :
  assert property (@(posedge clk) disable iff (!rst_n) maint_done_q && !$past(
      maint_done_q
  ) |-> irq_status_q[DONE_BIT])
  else $error("regs: command finished without IRQ_MAINT_DONE");

endmodule
