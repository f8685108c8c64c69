// ============================================================================
// shn_tb_acc.sv : word-owning accelerator L1 model
// ============================================================================

module shn_tb_acc #(
    parameter int CLIENT     = 0,
    parameter int LINE_BYTES = 64,
    parameter int RX_DEPTH   = 8
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic         lnk_rdy_o,
    input  logic         lnk_rdy_i,
    output logic         lnk_req_valid,
    output logic [ 98:0] lnk_req_flit,
    input  logic         lnk_req_crd_gen,
    input  logic         lnk_req_crd_wb,
    output logic         lnk_rspo_valid,
    output logic [ 62:0] lnk_rspo_flit,
    input  logic         lnk_rspo_crd,
    output logic         lnk_dato_valid,
    output logic [329:0] lnk_dato_flit,
    input  logic         lnk_dato_crd,
    input  logic         lnk_fwd_valid,
    input  logic [ 95:0] lnk_fwd_flit,
    output logic         lnk_fwd_crd,
    input  logic         lnk_rspi_valid,
    input  logic [ 62:0] lnk_rspi_flit,
    output logic         lnk_rspi_crd,
    input  logic         lnk_dati_valid,
    input  logic [329:0] lnk_dati_flit,
    output logic         lnk_dati_crd
);

  import shn_tb_pkg::*;

  acc_model m = new(CLIENT, LINE_BYTES);
  int crd_gen, crd_wb, crd_rsp, crd_dat;
  int owe_fwd, owe_rsp, owe_dat;
  bit up_q, up_qq;
  bit rdy_en = 1;

  // Before a reset of this client alone it issues no new command and keeps
  // its link as usual until no request is outstanding or waiting (phase A).
  // The level then falls for 3 cycles and rises again with no FWD credit
  // returned (phase B). Quiet rises 4 cycles after that rise at the
  // earliest, once every forward taken is answered and its last answer flit
  // has been sent.
  localparam int Q_NORMAL = 0;
  localparam int Q_DRAIN = 1;
  localparam int Q_LOW = 2;
  localparam int Q_CLOSED = 3;
  bit quiesce = 0;
  bit quiet = 0;
  int quiesce_phase = Q_NORMAL;
  int quiesce_low = 0;
  int quiesce_up = 0;

  initial void'($value$plusargs("acc_fwd_delay=%d", m.fwd_delay));

  // ---------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_req_valid  <= 0;
      lnk_rspo_valid <= 0;
      lnk_dato_valid <= 0;
      lnk_fwd_crd    <= 0;
      lnk_rspi_crd   <= 0;
      lnk_dati_crd   <= 0;
      m.reset();
      crd_gen = 0;
      crd_wb = 0;
      crd_rsp = 0;
      crd_dat = 0;
      owe_fwd = 0;
      owe_rsp = 0;
      owe_dat = 0;
      up_q = 0;
      up_qq = 0;
      quiet = 0;
      quiesce_phase = Q_NORMAL;
      quiesce_low = 0;
      quiesce_up = 0;
    end else begin
      automatic bit up = lnk_rdy_o && lnk_rdy_i;
      automatic bit sent = 0;

      // receive
      if (lnk_rspi_valid) begin
        m.take_rsp(flit_t'(lnk_rspi_flit));
        owe_rsp++;
      end
      if (lnk_dati_valid) begin
        m.take_dat(flit_t'(lnk_dati_flit));
        owe_dat++;
      end
      if (lnk_fwd_valid) begin
        m.take_fwd(flit_t'(lnk_fwd_flit));
        owe_fwd++;
      end
      m.service_held();
      if (!quiesce) m.step_cmd();

      // credits
      if (lnk_req_crd_gen) crd_gen++;
      if (lnk_req_crd_wb) crd_wb++;
      if (lnk_rspo_crd) crd_rsp++;
      if (lnk_dato_crd) crd_dat++;
      if (!up) begin
        crd_gen = 0;
        crd_wb  = 0;
        crd_rsp = 0;
        crd_dat = 0;
      end
      if (up && up_q && !up_qq) begin
        owe_fwd = RX_DEPTH;
        owe_rsp = RX_DEPTH;
        owe_dat = RX_DEPTH;
      end
      up_qq = up_q;
      up_q  = up;
      lnk_fwd_crd  <= 0;
      lnk_rspi_crd <= 0;
      lnk_dati_crd <= 0;
      if (up && up_qq) begin
        if (owe_fwd > 0 && quiesce_phase < Q_LOW && !m.stall()) begin
          lnk_fwd_crd <= 1;
          owe_fwd--;
        end
        if (owe_rsp > 0 && !m.stall()) begin
          lnk_rspi_crd <= 1;
          owe_rsp--;
        end
        if (owe_dat > 0 && !m.stall()) begin
          lnk_dati_crd <= 1;
          owe_dat--;
        end
      end
      if (!up) begin
        owe_fwd = 0;
        owe_rsp = 0;
        owe_dat = 0;
      end

      // send
      lnk_req_valid  <= 0;
      lnk_rspo_valid <= 0;
      lnk_dato_valid <= 0;
      if (up) begin
        if (m.wbq_q.size() > 0 && crd_wb > 0 && !m.stall()) begin
          lnk_req_valid <= 1;
          lnk_req_flit  <= m.wbq_q.pop_front();
          crd_wb--;
        end else if (m.req_q.size() > 0 && crd_gen > 0 && !m.stall()) begin
          lnk_req_valid <= 1;
          lnk_req_flit  <= m.req_q.pop_front();
          crd_gen--;
        end
        if (m.rsp_q.size() > 0 && crd_rsp > 0 && !m.stall()) begin
          lnk_rspo_valid <= 1;
          lnk_rspo_flit  <= m.rsp_q.pop_front();
          crd_rsp--;
          sent = 1;
        end
        if (m.dat_q.size() > 0 && crd_dat > 0 && !m.stall()) begin
          lnk_dato_valid <= 1;
          lnk_dato_flit  <= m.dat_q.pop_front();
          crd_dat--;
          sent = 1;
        end
      end

      // quiesce for a reset alone
      if (quiesce_low > 0) quiesce_low--;
      if (!quiesce) begin
        quiesce_phase = Q_NORMAL;
      end else begin
        case (quiesce_phase)
          Q_NORMAL: quiesce_phase = Q_DRAIN;
          Q_DRAIN:
          if (m.req_q.size() == 0 && m.wbq_q.size() == 0 && m.n_out == 0) begin
            quiesce_phase = Q_LOW;
            quiesce_low   = 3;
          end
          Q_LOW:
          if (quiesce_low == 0) begin
            quiesce_phase = Q_CLOSED;
            quiesce_up    = 0;
          end
          default:  if (quiesce_up < 4) quiesce_up++;
        endcase
      end
      quiet = quiesce_phase == Q_CLOSED && quiesce_up >= 4 && up && !sent && m.held.size() == 0 &&
          m.rsp_q.size() == 0 && m.dat_q.size() == 0 && m.req_q.size() == 0 && m.wbq_q.size() == 0 &&
          m.n_out == 0;
    end
  end

  assign lnk_rdy_o = rdy_en && rst_n && quiesce_low == 0;

endmodule
