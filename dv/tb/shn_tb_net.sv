// ============================================================================
// shn_tb_net.sv : network model with credit stalls and routing
// ============================================================================

module shn_tb_net #(
    parameter int NUM_SLICES  = 1,
    parameter int NUM_CLIENTS = 4,
    parameter int RX_DEPTH    = 8
) (
    input logic clk,
    input logic rst_n,

    // slice side
    input  logic [    NUM_SLICES-1:0] s_rdy_o,
    output logic [    NUM_SLICES-1:0] s_rdy_i,
    output logic [    NUM_SLICES-1:0] s_req_valid,
    output logic [ NUM_SLICES*99-1:0] s_req_flit,
    input  logic [    NUM_SLICES-1:0] s_req_crd_gen,
    input  logic [    NUM_SLICES-1:0] s_req_crd_wb,
    output logic [    NUM_SLICES-1:0] s_rspi_valid,
    output logic [ NUM_SLICES*63-1:0] s_rspi_flit,
    input  logic [    NUM_SLICES-1:0] s_rspi_crd,
    output logic [    NUM_SLICES-1:0] s_dati_valid,
    output logic [NUM_SLICES*330-1:0] s_dati_flit,
    input  logic [    NUM_SLICES-1:0] s_dati_crd,
    input  logic [    NUM_SLICES-1:0] s_fwd_valid,
    input  logic [ NUM_SLICES*96-1:0] s_fwd_flit,
    output logic [    NUM_SLICES-1:0] s_fwd_crd,
    input  logic [    NUM_SLICES-1:0] s_rspo_valid,
    input  logic [ NUM_SLICES*63-1:0] s_rspo_flit,
    output logic [    NUM_SLICES-1:0] s_rspo_crd,
    input  logic [    NUM_SLICES-1:0] s_dato_valid,
    input  logic [NUM_SLICES*330-1:0] s_dato_flit,
    output logic [    NUM_SLICES-1:0] s_dato_crd,

    // client side
    input  logic [    NUM_CLIENTS-1:0] c_rdy_o,
    output logic [    NUM_CLIENTS-1:0] c_rdy_i,
    input  logic [    NUM_CLIENTS-1:0] c_req_valid,
    input  logic [ NUM_CLIENTS*99-1:0] c_req_flit,
    output logic [    NUM_CLIENTS-1:0] c_req_crd_gen,
    output logic [    NUM_CLIENTS-1:0] c_req_crd_wb,
    input  logic [    NUM_CLIENTS-1:0] c_rspo_valid,
    input  logic [ NUM_CLIENTS*63-1:0] c_rspo_flit,
    output logic [    NUM_CLIENTS-1:0] c_rspo_crd,
    input  logic [    NUM_CLIENTS-1:0] c_dato_valid,
    input  logic [NUM_CLIENTS*330-1:0] c_dato_flit,
    output logic [    NUM_CLIENTS-1:0] c_dato_crd,
    output logic [    NUM_CLIENTS-1:0] c_fwd_valid,
    output logic [ NUM_CLIENTS*96-1:0] c_fwd_flit,
    input  logic [    NUM_CLIENTS-1:0] c_fwd_crd,
    output logic [    NUM_CLIENTS-1:0] c_rspi_valid,
    output logic [ NUM_CLIENTS*63-1:0] c_rspi_flit,
    input  logic [    NUM_CLIENTS-1:0] c_rspi_crd,
    output logic [    NUM_CLIENTS-1:0] c_dati_valid,
    output logic [NUM_CLIENTS*330-1:0] c_dati_flit,
    input  logic [    NUM_CLIENTS-1:0] c_dati_crd
);

  import shn_tb_pkg::*;

  `include "shn_home.vh"

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------
  int unsigned     stall_pct = 10;
  int unsigned     crd_pct = 10;
  int unsigned     max_lat = 4;
  bit              observe = 1;
  bit              net_rdy_s      [ NUM_SLICES];
  bit              net_rdy_c      [NUM_CLIENTS];
  int              misroute       [NUM_CLIENTS];

  // measurement
  longint unsigned req_to_slice   [ NUM_SLICES];
  longint unsigned req_op_to_slice[ NUM_SLICES] [8];
  longint unsigned req_crd_wait   [ NUM_SLICES] [2];
  longint unsigned req_none       [ NUM_SLICES];

  // ---------------------------------------------------------------------------
  // Test hooks
  // ---------------------------------------------------------------------------
  // hold_c and hold_s keep a class queue toward one endpoint from delivering,
  // fwd_crd_period paces the FWD credits returned to a slice, dat_crd_left
  // caps the DAT credits still returned to a slice (-1 for no cap), and
  // swallow takes a client's forward answers off the network unobserved, for
  // forwards that a test injected at its link.
  bit              hold_c         [NUM_CLIENTS] [3];
  bit              hold_s         [ NUM_SLICES] [4];
  int unsigned     fwd_crd_period [ NUM_SLICES];
  int              dat_crd_left   [ NUM_SLICES];
  bit              swallow        [NUM_CLIENTS];
  int              park_rsp_op    [NUM_CLIENTS];
  flit_t           parked         [NUM_CLIENTS] [$];
  bit              log_en         [NUM_CLIENTS];

  typedef struct {
    longint t;
    int     cls;
    bit     to_client;
    flit_t  f;
  } log_t;
  log_t            log_q    [NUM_CLIENTS][$];
  flit_t           swallowed[NUM_CLIENTS][$];
  longint unsigned delivered[NUM_CLIENTS][3];

  // ---------------------------------------------------------------------------
  // Queues toward each endpoint
  // ---------------------------------------------------------------------------
  typedef struct {
    flit_t  f;
    longint t;
  } item_t;

  // slice classes 0 REQ general, 1 REQ writeback, 2 RSP, 3 DAT
  item_t sq[NUM_SLICES][4][$];
  // client classes 0 FWD, 1 RSP, 2 DAT
  item_t cq[NUM_CLIENTS][3][$];

  int s_tx_crd[NUM_SLICES][4];
  int c_tx_crd[NUM_CLIENTS][3];

  // receive side: credits owed to the sender and credits it still holds
  int s_owed[NUM_SLICES][3];
  int s_held[NUM_SLICES][3];
  int c_owed[NUM_CLIENTS][4];
  int c_held[NUM_CLIENTS][4];

  bit s_up_q[NUM_SLICES];
  bit c_up_q[NUM_CLIENTS];
  bit s_up_qq[NUM_SLICES];
  bit c_up_qq[NUM_CLIENTS];

  initial begin
    void'($value$plusargs("net_stall=%d", stall_pct));
    void'($value$plusargs("net_crd_stall=%d", crd_pct));
    void'($value$plusargs("net_lat=%d", max_lat));
    for (int s = 0; s < NUM_SLICES; s++) begin
      net_rdy_s[s] = 1;
      fwd_crd_period[s] = 0;
      dat_crd_left[s] = -1;
      for (int k = 0; k < 4; k++) hold_s[s][k] = 0;
    end
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      net_rdy_c[c] = 1;
      misroute[c] = -1;
      swallow[c] = 0;
      park_rsp_op[c] = -1;
      log_en[c] = 0;
      for (int k = 0; k < 3; k++) hold_c[c][k] = 0;
    end
  end

  rand_stream rng = new("net");

  function automatic bit stall(int unsigned pct);
    return rng.chance(pct);
  endfunction

  function automatic void inject_client(int c, int cls, flit_t f);
    item_t it;
    it.f = f;
    it.t = longint'(shn_tb_pkg::cycle);
    cq[c][cls].push_back(it);
  endfunction

  // RSP flits of one opcode toward a client wait aside until released
  function automatic void release_parked(int c);
    park_rsp_op[c] = -1;
    while (parked[c].size() > 0) begin
      item_t it;
      it.f = parked[c].pop_back();
      it.t = longint'(shn_tb_pkg::cycle);
      cq[c][1].push_front(it);
    end
  endfunction

  function automatic void log_flit(int c, int cls, bit to_client, flit_t f);
    log_t l;
    if (!log_en[c]) return;
    l.t = longint'(shn_tb_pkg::cycle);
    l.cls = cls;
    l.to_client = to_client;
    l.f = f;
    log_q[c].push_back(l);
  endfunction

  // forward answers of a swallowing client: every RSP and FwdData
  function automatic bit take_answer(int c, int cls, flit_t f);
    if (!swallow[c]) return 0;
    if (cls == 3 && f[DAT_OP_LSB+:3] != DAT_FWDDATA) return 0;
    swallowed[c].push_back(f);
    return 1;
  endfunction

  function automatic longint due();
    return longint'(shn_tb_pkg::cycle) + 1 + longint'(rng.range(max_lat));
  endfunction

  function automatic void push_slice(int s, int cls, flit_t f);
    item_t it;
    it.f = f;
    it.t = due();
    sq[s][cls].push_back(it);
  endfunction

  function automatic void push_client(int c, int cls, flit_t f);
    item_t it;
    it.f = f;
    it.t = due();
    // only RspErr ERR_SRC can name a client that does not exist, and it is dropped
    if (c >= NUM_CLIENTS) begin
      if (cls != 1 || f[RSP_OP_LSB+:4] != RSP_ERR || f[RSP_ERR_LSB+:4] != ERR_SRC)
        fail($sformatf("flit class %0d to client %0d, outside the client range", cls, c));
      return;
    end
    cq[c][cls].push_back(it);
  endfunction

  function automatic bit s_up(int s);
    return net_rdy_s[s] && s_rdy_o[s];
  endfunction

  function automatic bit c_up(int c);
    return net_rdy_c[c] && c_rdy_o[c];
  endfunction

  function automatic int queued();
    int n = 0;
    for (int s = 0; s < NUM_SLICES; s++) for (int k = 0; k < 4; k++) n += sq[s][k].size();
    for (int c = 0; c < NUM_CLIENTS; c++) for (int k = 0; k < 3; k++) n += cq[c][k].size();
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle of the network
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_req_valid  <= '0;
      s_rspi_valid <= '0;
      s_dati_valid <= '0;
      s_fwd_crd    <= '0;
      s_rspo_crd   <= '0;
      s_dato_crd   <= '0;
      c_req_crd_gen <= '0;
      c_req_crd_wb <= '0;
      c_rspo_crd   <= '0;
      c_dato_crd   <= '0;
      c_fwd_valid  <= '0;
      c_rspi_valid <= '0;
      c_dati_valid <= '0;
      // flits in flight go with the credits, or a client could answer a
      // forward from before the reset
      for (int s = 0; s < NUM_SLICES; s++) for (int k = 0; k < 4; k++) sq[s][k].delete();
      for (int c = 0; c < NUM_CLIENTS; c++) for (int k = 0; k < 3; k++) cq[c][k].delete();
      for (int s = 0; s < NUM_SLICES; s++) begin
        s_up_q[s]  = 0;
        s_up_qq[s] = 0;
        for (int k = 0; k < 4; k++) s_tx_crd[s][k] = 0;
        for (int k = 0; k < 3; k++) begin
          s_owed[s][k] = 0;
          s_held[s][k] = 0;
        end
      end
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        c_up_q[c]  = 0;
        c_up_qq[c] = 0;
        for (int k = 0; k < 3; k++) c_tx_crd[c][k] = 0;
        for (int k = 0; k < 4; k++) begin
          c_owed[c][k] = 0;
          c_held[c][k] = 0;
        end
      end
    end else begin
      logic [NUM_SLICES-1:0] v_req, v_rspi, v_dati, k_fwd, k_rspo, k_dato;
      logic [NUM_CLIENTS-1:0] v_fwd, v_rspi_c, v_dati_c, k_gen, k_wb, k_rspo_c, k_dato_c;
      v_req = '0;
      v_rspi = '0;
      v_dati = '0;
      k_fwd = '0;
      k_rspo = '0;
      k_dato = '0;
      v_fwd = '0;
      v_rspi_c = '0;
      v_dati_c = '0;
      k_gen = '0;
      k_wb = '0;
      k_rspo_c = '0;
      k_dato_c = '0;

      // receive from slices
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (s_fwd_valid[s]) begin
          automatic flit_t f = flit_t'(s_fwd_flit[s*96+:96]);
          if (!s_up(s) || s_held[s][0] == 0)
            fail($sformatf("slice %0d sent FWD without a credit", s));
          else s_held[s][0]--;
          if (int'(f[FWD_SLICE_LSB+:4]) != s)
            fail($sformatf("slice %0d FWD names slice %0d", s, f[FWD_SLICE_LSB+:4]));
          if (observe) obs_fwd(s, f);
          push_client(int'(f[FWD_DST_LSB+:5]), 0, f);
          s_owed[s][0]++;
        end
        if (s_rspo_valid[s]) begin
          automatic flit_t f = flit_t'(s_rspo_flit[s*63+:63]);
          if (!s_up(s) || s_held[s][1] == 0)
            fail($sformatf("slice %0d sent RSP without a credit", s));
          else s_held[s][1]--;
          if (int'(f[RSP_SLICE_LSB+:4]) != s)
            fail($sformatf("slice %0d RSP names slice %0d", s, f[RSP_SLICE_LSB+:4]));
          if (observe) obs_home_rsp(s, f);
          push_client(int'(f[RSP_CLIENT_LSB+:5]), 1, f);
          s_owed[s][1]++;
        end
        if (s_dato_valid[s]) begin
          automatic flit_t f = flit_t'(s_dato_flit[s*330+:330]);
          if (!s_up(s) || s_held[s][2] == 0)
            fail($sformatf("slice %0d sent DAT without a credit", s));
          else s_held[s][2]--;
          if (int'(f[DAT_SLICE_LSB+:4]) != s)
            fail($sformatf("slice %0d DAT names slice %0d", s, f[DAT_SLICE_LSB+:4]));
          if (observe) obs_home_dat(s, f);
          push_client(int'(f[DAT_CLIENT_LSB+:5]), 2, f);
          s_owed[s][2]++;
        end
      end

      // Receive from clients. A flit that a client took with a credit in the
      // cycle its level fell still arrives one cycle later.
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        if (c_req_valid[c]) begin
          automatic flit_t f = flit_t'(c_req_flit[c*99+:99]);
          automatic bit wb = (f[REQ_OP_LSB+:3] == REQ_WB);
          automatic int dst = int'(shn_home_slice(f[REQ_LADDR_LSB+:46]));
          if (dst != home_of(f[REQ_LADDR_LSB+:46]))
            fail("home function disagrees with the reference");
          if (misroute[c] >= 0) begin
            dst = misroute[c];
            misroute[c] = -1;
          end
          if (!(c_up(c) || c_up_q[c]) || c_held[c][wb?1 : 0] == 0)
            fail($sformatf("client %0d sent REQ without a credit", c));
          else c_held[c][wb?1 : 0]--;
          log_flit(c, wb ? 1 : 0, 0, f);
          if (observe) obs_req(c, f, dst);
          push_slice(dst, wb ? 1 : 0, f);
          c_owed[c][wb?1 : 0]++;
        end
        if (c_rspo_valid[c]) begin
          automatic flit_t f = flit_t'(c_rspo_flit[c*63+:63]);
          automatic int dst = int'(f[RSP_SLICE_LSB+:4]);
          if (!(c_up(c) || c_up_q[c]) || c_held[c][2] == 0)
            fail($sformatf("client %0d sent RSP without a credit", c));
          else c_held[c][2]--;
          log_flit(c, 2, 0, f);
          if (take_answer(c, 2, f)) begin
            // injected forward answered, kept for the test
          end else if (dst >= NUM_SLICES) begin
            fail($sformatf("client %0d RSP to slice %0d", c, dst));
          end else begin
            if (observe) obs_cli_rsp(c, dst, f);
            push_slice(dst, 2, f);
          end
          c_owed[c][2]++;
        end
        if (c_dato_valid[c]) begin
          automatic flit_t f = flit_t'(c_dato_flit[c*330+:330]);
          automatic int dst = int'(f[DAT_SLICE_LSB+:4]);
          if (!(c_up(c) || c_up_q[c]) || c_held[c][3] == 0)
            fail($sformatf("client %0d sent DAT without a credit", c));
          else c_held[c][3]--;
          log_flit(c, 3, 0, f);
          if (take_answer(c, 3, f)) begin
            // injected forward answered, kept for the test
          end else if (dst >= NUM_SLICES) begin
            fail($sformatf("client %0d DAT to slice %0d", c, dst));
          end else begin
            if (observe) obs_cli_dat(c, dst, f);
            push_slice(dst, 3, f);
          end
          c_owed[c][3]++;
        end
      end

      // link levels and credit return toward slices
      for (int s = 0; s < NUM_SLICES; s++) begin
        automatic bit up = s_up(s);
        // credits start in the second cycle the link is up
        if (up && s_up_q[s] && !s_up_qq[s]) begin
          for (int k = 0; k < 3; k++) begin
            s_owed[s][k] = RX_DEPTH;
            s_held[s][k] = 0;
          end
        end
        s_up_qq[s] = s_up_q[s];
        if (!up) begin
          for (int k = 0; k < 4; k++) s_tx_crd[s][k] = 0;
          for (int k = 0; k < 3; k++) s_owed[s][k] = 0;
        end
        s_up_q[s] = up;
        if (up) begin
          if (s_owed[s][0] > 0 && !stall(
                  crd_pct
              ) && (fwd_crd_period[s] == 0 || (shn_tb_pkg::cycle % fwd_crd_period[s]) == 0)) begin
            k_fwd[s] = 1;
            s_owed[s][0]--;
            s_held[s][0]++;
          end
          if (s_owed[s][1] > 0 && !stall(crd_pct)) begin
            k_rspo[s] = 1;
            s_owed[s][1]--;
            s_held[s][1]++;
          end
          // the cap is tested after the draw, so an uncapped run draws as before
          if (s_owed[s][2] > 0 && !stall(crd_pct) && dat_crd_left[s] != 0) begin
            k_dato[s] = 1;
            s_owed[s][2]--;
            s_held[s][2]++;
            if (dat_crd_left[s] > 0) dat_crd_left[s]--;
          end
        end

        // credits from the slice
        if (s_req_crd_gen[s]) s_tx_crd[s][0]++;
        if (s_req_crd_wb[s]) s_tx_crd[s][1]++;
        if (s_rspi_crd[s]) s_tx_crd[s][2]++;
        if (s_dati_crd[s]) s_tx_crd[s][3]++;
        if ((s_req_crd_gen[s] || s_req_crd_wb[s] || s_rspi_crd[s] || s_dati_crd[s]) && !up)
          fail($sformatf("slice %0d returned a credit while its link is down", s));
        for (int k = 0; k < 4; k++)
        if (s_tx_crd[s][k] > 16)
          fail($sformatf("slice %0d granted more than 16 credits in class %0d", s, k));

        // send toward the slice, REQ general and writeback share one flit bus
        if (up) begin
          automatic int pick = -1;
          for (int k = 0; k < 2; k++)
          if (sq[s][k].size() > 0 && s_tx_crd[s][k] == 0) req_crd_wait[s][k]++;
          if (sq[s][0].size() == 0 && sq[s][1].size() == 0) req_none[s]++;
          if (sq[s][1].size() > 0 && s_tx_crd[s][1] > 0 && !hold_s[s][1] && sq[s][1][0].t <= longint'(cycle) && !stall(
                  stall_pct
              ))
            pick = 1;
          else if (sq[s][0].size() > 0 && s_tx_crd[s][0] > 0 && !hold_s[s][0] && sq[s][0][0].t <= longint'(cycle) && !stall(
                  stall_pct
              ))
            pick = 0;
          if (pick >= 0) begin
            automatic item_t it = sq[s][pick].pop_front();
            s_tx_crd[s][pick]--;
            v_req[s] = 1;
            s_req_flit[s*99+:99] <= it.f[98:0];
            req_to_slice[s]++;
            req_op_to_slice[s][req_op(it.f)]++;
            if (observe) obs_req_accept(req_src(it.f), it.f);
          end
          if (sq[s][2].size() > 0 && s_tx_crd[s][2] > 0 && !hold_s[s][2] && sq[s][2][0].t <= longint'(cycle) && !stall(
                  stall_pct
              )) begin
            automatic item_t it = sq[s][2].pop_front();
            s_tx_crd[s][2]--;
            v_rspi[s] = 1;
            s_rspi_flit[s*63+:63] <= it.f[62:0];
          end
          if (sq[s][3].size() > 0 && s_tx_crd[s][3] > 0 && !hold_s[s][3] && sq[s][3][0].t <= longint'(cycle) && !stall(
                  stall_pct
              )) begin
            automatic item_t it = sq[s][3].pop_front();
            s_tx_crd[s][3]--;
            v_dati[s] = 1;
            s_dati_flit[s*330+:330] <= it.f[329:0];
          end
        end
      end

      // link levels and credit return toward clients
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        automatic bit up = c_up(c);
        if (up && c_up_q[c] && !c_up_qq[c]) begin
          for (int k = 0; k < 4; k++) begin
            c_owed[c][k] = RX_DEPTH;
            c_held[c][k] = 0;
          end
        end
        c_up_qq[c] = c_up_q[c];
        if (!up) begin
          for (int k = 0; k < 3; k++) c_tx_crd[c][k] = 0;
          for (int k = 0; k < 4; k++) c_owed[c][k] = 0;
        end
        c_up_q[c] = up;
        if (up) begin
          if (c_owed[c][0] > 0 && !stall(crd_pct)) begin
            k_gen[c] = 1;
            c_owed[c][0]--;
            c_held[c][0]++;
          end
          if (c_owed[c][1] > 0 && !stall(crd_pct)) begin
            k_wb[c] = 1;
            c_owed[c][1]--;
            c_held[c][1]++;
          end
          if (c_owed[c][2] > 0 && !stall(crd_pct)) begin
            k_rspo_c[c] = 1;
            c_owed[c][2]--;
            c_held[c][2]++;
          end
          if (c_owed[c][3] > 0 && !stall(crd_pct)) begin
            k_dato_c[c] = 1;
            c_owed[c][3]--;
            c_held[c][3]++;
          end
        end

        if (c_fwd_crd[c]) c_tx_crd[c][0]++;
        if (c_rspi_crd[c]) c_tx_crd[c][1]++;
        if (c_dati_crd[c]) c_tx_crd[c][2]++;
        for (int k = 0; k < 3; k++)
        if (c_tx_crd[c][k] > 16)
          fail($sformatf("client %0d granted more than 16 credits in class %0d", c, k));

        if (cq[c][1].size() > 0 && park_rsp_op[c] >= 0 && int'(cq[c][1][0].f[RSP_OP_LSB +: 4]) == park_rsp_op[c])
          parked[c].push_back(cq[c][1].pop_front().f);
        if (up) begin
          if (cq[c][0].size() > 0 && c_tx_crd[c][0] > 0 && !hold_c[c][0] && cq[c][0][0].t <= longint'(cycle) && !stall(
                  stall_pct
              )) begin
            automatic item_t it = cq[c][0].pop_front();
            c_tx_crd[c][0]--;
            v_fwd[c] = 1;
            c_fwd_flit[c*96+:96] <= it.f[95:0];
            delivered[c][0]++;
            log_flit(c, 0, 1, it.f);
            note($sformatf(
                 "fwd op%0d line %0h delivered to c%0d",
                 it.f[FWD_OP_LSB+:3],
                 it.f[FWD_LADDR_LSB+:46],
                 c
                 ));
          end
          if (cq[c][1].size() > 0 && c_tx_crd[c][1] > 0 && !hold_c[c][1] && cq[c][1][0].t <= longint'(cycle) && !stall(
                  stall_pct
              )) begin
            automatic item_t it = cq[c][1].pop_front();
            c_tx_crd[c][1]--;
            v_rspi_c[c] = 1;
            c_rspi_flit[c*63+:63] <= it.f[62:0];
            delivered[c][1]++;
            log_flit(c, 1, 1, it.f);
          end
          if (cq[c][2].size() > 0 && c_tx_crd[c][2] > 0 && !hold_c[c][2] && cq[c][2][0].t <= longint'(cycle) && !stall(
                  stall_pct
              )) begin
            automatic item_t it = cq[c][2].pop_front();
            c_tx_crd[c][2]--;
            v_dati_c[c] = 1;
            c_dati_flit[c*330+:330] <= it.f[329:0];
            delivered[c][2]++;
            log_flit(c, 2, 1, it.f);
          end
        end
      end

      s_req_valid   <= v_req;
      s_rspi_valid  <= v_rspi;
      s_dati_valid  <= v_dati;
      s_fwd_crd     <= k_fwd;
      s_rspo_crd    <= k_rspo;
      s_dato_crd    <= k_dato;
      c_fwd_valid   <= v_fwd;
      c_rspi_valid  <= v_rspi_c;
      c_dati_valid  <= v_dati_c;
      c_req_crd_gen <= k_gen;
      c_req_crd_wb  <= k_wb;
      c_rspo_crd    <= k_rspo_c;
      c_dato_crd    <= k_dato_c;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) s_rdy_i[s] = net_rdy_s[s] && rst_n;
    for (int c = 0; c < NUM_CLIENTS; c++) c_rdy_i[c] = net_rdy_c[c] && rst_n;
  end

endmodule
