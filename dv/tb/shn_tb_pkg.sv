// ============================================================================
// shn_tb_pkg.sv : reference model, shadow memory and scoreboard
// ============================================================================

package shn_tb_pkg;

  `include "shn_msg.vh"
  `include "shn_regs.vh"

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  int unsigned cfg_slices = 1;
  int unsigned cfg_sets = 16;
  int unsigned cfg_ways = 4;
  int unsigned cfg_line_bytes = 64;
  int unsigned cfg_words = 16;
  int unsigned cfg_clients = 4;
  int unsigned cfg_trackers = 8;
  int unsigned cfg_laddr_w = 42;
  int unsigned cfg_sharers_en = 1;
  bit [31:0] cfg_s_capable = 32'hFFFF_FFFF;
  bit [31:0] cfg_line_owners = 32'hFFFF_FFFF;

  // Line-granular clients that a test lets take part of a line, against
  // rule 13 of section 7
  bit part_line_owner[32];

  int unsigned cfg_bound = 20000;
  int unsigned cfg_max_errors = 20;
  bit cfg_verbose = 0;
  string cfg_test = "";

  // client kinds
  localparam int KIND_ACC = 0;
  localparam int KIND_MESI = 1;
  localparam int KIND_GPU = 2;
  int client_kind[32];

  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void note(string msg);
    if (cfg_verbose) $display("[%0d] %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Flit field access
  // ---------------------------------------------------------------------------
  typedef logic [DAT_W-1:0] flit_t;

  function automatic bit [45:0] req_laddr(flit_t f);
    return f[REQ_LADDR_LSB+:46];
  endfunction
  function automatic bit [31:0] req_wmask(flit_t f);
    return f[REQ_WMASK_LSB+:32];
  endfunction
  function automatic bit [2:0] req_op(flit_t f);
    return f[REQ_OP_LSB+:3];
  endfunction
  function automatic int req_src(flit_t f);
    return int'(f[REQ_SRC_LSB+:5]);
  endfunction
  function automatic int req_txn(flit_t f);
    return int'(f[REQ_TXN_LSB+:8]);
  endfunction

  function automatic flit_t make_req(bit [2:0] op, bit gran, bit [31:0] wmask, bit [45:0] laddr,
                                     int src, int txn, bit [2:0] amo_op, bit amo_size);
    flit_t f = '0;
    f[REQ_OP_LSB+:3]     = op;
    f[REQ_GRAN_LSB]      = gran;
    f[REQ_WMASK_LSB+:32] = wmask;
    f[REQ_LADDR_LSB+:46] = laddr;
    f[REQ_SRC_LSB+:5]    = src[4:0];
    f[REQ_TXN_LSB+:8]    = txn[7:0];
    f[REQ_AMO_LSB+:3]    = amo_op;
    f[REQ_AMOSZ_LSB]     = amo_size;
    return f;
  endfunction

  function automatic flit_t make_rsp(bit [3:0] op, int client, int slice, int txn, int trk,
                                     bit [31:0] wmask, bit [3:0] err);
    flit_t f = '0;
    f[RSP_OP_LSB+:4]     = op;
    f[RSP_CLIENT_LSB+:5] = client[4:0];
    f[RSP_SLICE_LSB+:4]  = slice[3:0];
    f[RSP_TXN_LSB+:8]    = txn[7:0];
    f[RSP_TRK_LSB+:6]    = trk[5:0];
    f[RSP_WMASK_LSB+:32] = wmask;
    f[RSP_ERR_LSB+:4]    = err;
    return f;
  endfunction

  function automatic flit_t make_dat(bit [2:0] op, int client, int slice, int txn, int trk,
                                     int chunk, bit [7:0] wval, bit [31:0] be, bit last,
                                     bit [255:0] data, bit keeps);
    flit_t f = '0;
    f[DAT_OP_LSB+:3]     = op;
    f[DAT_CLIENT_LSB+:5] = client[4:0];
    f[DAT_SLICE_LSB+:4]  = slice[3:0];
    f[DAT_TXN_LSB+:8]    = txn[7:0];
    f[DAT_TRK_LSB+:6]    = trk[5:0];
    f[DAT_CHUNK_LSB+:2]  = chunk[1:0];
    f[DAT_WVAL_LSB+:8]   = wval;
    f[DAT_BE_LSB+:32]    = be;
    f[DAT_LAST_LSB]      = last;
    f[DAT_KEEPS_LSB]     = keeps;
    f[DAT_DATA_LSB+:256] = data;
    return f;
  endfunction

  // ---------------------------------------------------------------------------
  // Initial memory contents
  // ---------------------------------------------------------------------------
  // Memory that was never written reads as a hash of its address, so the
  // shadow knows every word without a preload.
  int unsigned mem_seed = 32'h5eed_0001;

  function automatic bit [31:0] mem_init_word(bit [45:0] laddr, int w);
    bit [63:0] x = {laddr, 5'(w), 13'd0} ^ {32'h9E37_79B9, mem_seed};
    x = x ^ (x >> 31);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    x = x ^ (x >> 29);
    x = x * 64'h94D0_49BB_1331_11EB;
    x = x ^ (x >> 32);
    return x[31:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Shadow memory and home state of the reference model
  // ---------------------------------------------------------------------------
  bit [31:0] shadow[longint];
  int owner[longint];
  bit [31:0] sharers[longint];
  bit [31:0] touched_lines[longint];

  function automatic longint wkey(bit [45:0] laddr, int w);
    return (longint'(laddr) << 5) | longint'(w);
  endfunction

  function automatic bit [31:0] line_mask();
    return (cfg_words == 32) ? 32'hFFFF_FFFF : ((32'd1 << cfg_words) - 1);
  endfunction

  function automatic int set_of(bit [45:0] laddr);
    return int'(laddr & 46'(cfg_sets - 1));
  endfunction

  function automatic bit [31:0] be_merge(bit [31:0] old, bit [31:0] nv, bit [3:0] be);
    bit [31:0] r = old;
    for (int b = 0; b < 4; b++) if (be[b]) r[8*b+:8] = nv[8*b+:8];
    return r;
  endfunction


  // ---------------------------------------------------------------------------
  // Random streams
  // ---------------------------------------------------------------------------
  // Every model, client and test process draws from a stream of its own,
  // seeded from the test seed and the stream's name. Verilator may run the
  // processes of one time step in any order, and a shared generator would
  // hand out its values in that order.
  function automatic int test_seed();
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    return seed;
  endfunction

  function automatic bit [63:0] mix64(bit [63:0] x);
    x = x ^ (x >> 30);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    x = x ^ (x >> 27);
    x = x * 64'h94D0_49BB_1331_11EB;
    return x ^ (x >> 31);
  endfunction

  typedef class rand_stream;
  rand_stream streams[$];

  class rand_stream;
    string                  name;
    bit              [63:0] state;
    bit              [63:0] name_hash;
    bit              [63:0] digest;
    longint unsigned        draws;

    function new(string stream_name);
      bit [63:0] h = 64'hCBF2_9CE4_8422_2325;
      name = stream_name;
      for (int i = 0; i < name.len(); i++) h = (h ^ 64'(name[i])) * 64'h0000_0100_0000_01B3;
      name_hash = h;
      state = mix64(h ^ mix64(64'(test_seed())));
      digest = 0;
      draws = 0;
      streams.push_back(this);
    endfunction

    function bit [31:0] next();
      bit [63:0] x;
      state = state + 64'h9E37_79B9_7F4A_7C15;
      x = mix64(state);
      digest = mix64(digest ^ x);
      draws++;
      return x[63:32];
    endfunction

    // the same bounds as $urandom_range, either order
    function int unsigned range(int unsigned bound_a, int unsigned bound_b = 0);
      int unsigned low = (bound_a < bound_b) ? bound_a : bound_b;
      int unsigned span = (bound_a < bound_b) ? bound_b - bound_a : bound_a - bound_b;
      bit [31:0] x = next();
      if (span == 32'hFFFF_FFFF) return x;
      return low + int'(64'(x) % (64'(span) + 64'd1));
    endfunction

    function bit chance(int unsigned pct);
      return range(99) < pct;
    endfunction
  endclass

  // Rows of the RAM backdoors, drawn and folded into the digest 32 bits at a
  // time
  class ram_rows #(
      int WIDTH = 32
  );
    static function logic [WIDTH-1:0] random_row(rand_stream rng);
      logic [WIDTH+31:0] row = '0;
      for (int b = 0; b < WIDTH; b += 32) row[b+:32] = rng.next();
      return row[WIDTH-1:0];
    endfunction

    static function void digest_row(rand_stream rng, logic [WIDTH-1:0] value);
      logic [WIDTH+31:0] row = {32'd0, value};
      for (int b = 0; b < WIDTH; b += 32) rng.digest = mix64(rng.digest ^ 64'(row[b+:32]));
    endfunction
  endclass

  rand_stream cmd_rng[32];
  rand_stream test_rng;

  // command data and random choices for one client
  function automatic rand_stream client_rng(int client);
    if (cmd_rng[client] == null) cmd_rng[client] = new($sformatf("client%0d", client));
    return cmd_rng[client];
  endfunction

  // the test's own choices, outside any one client
  function automatic rand_stream main_rng();
    if (test_rng == null) test_rng = new("test");
    return test_rng;
  endfunction

  // The streams are created in process order, so the total is summed in an
  // order-free way.
  function automatic void report_streams(bit each);
    bit [63:0] total = 0;
    longint unsigned draws = 0;
    foreach (streams[i]) begin
      total = total + mix64(streams[i].name_hash ^ streams[i].digest);
      draws += streams[i].draws;
      if (each)
        $display(
            "  stream %-10s %0d draws, digest %016h",
            streams[i].name,
            streams[i].draws,
            streams[i].digest
        );
    end
    $display("  stimulus %0d streams, %0d draws, digest %016h", streams.size(), draws, total);
  endfunction

  // ---------------------------------------------------------------------------
  // Client commands
  // ---------------------------------------------------------------------------
  localparam int CMD_READ = 0;
  localparam int CMD_SHARE = 1;
  localparam int CMD_WRITE = 2;
  localparam int CMD_OWN = 3;
  localparam int CMD_AMO = 4;
  localparam int CMD_OWN_DATA = 5;
  localparam int CMD_WB = 6;
  localparam int CMD_RAW = 7;
  localparam int CMD_LOCAL_WR = 8;
  localparam int CMD_FLUSH = 9;
  localparam int CMD_DROP_S = 10;
  localparam int CMD_ACQUIRE = 11;
  localparam int CMD_RELEASE = 12;
  localparam int CMD_EVICT = 13;
  localparam int CMD_FENCE = 14;

  typedef struct {
    int        kind;
    bit [45:0] laddr;
    bit [31:0] wmask;
    bit [31:0] data[32];
    bit [3:0]  be[32];
    bit [2:0]  amo_op;
    bit        amo_size;
    bit [2:0]  raw_op;
    bit        raw_gran;
    int        raw_src;
    longint    t_put;
  } cmd_t;

  cmd_t cmd_q[32][$];
  int unsigned knob_stall[32] = '{default: 10};
  int unsigned knob_max_out[32] = '{default: 16};
  int unsigned knob_fwd_delay[32] = '{default: 0};
  int out_words[longint];

  // ---------------------------------------------------------------------------
  // Memory behind every slice, one 32-byte beat per entry
  // ---------------------------------------------------------------------------
  // Slices never share a line, so one store serves every AXI4 memory.
  bit [255:0] axi_mem[longint];
  bit [3:0] axi_pois[longint];
  bit [3:0] axi_rerr[longint];
  bit axi_werr[longint];

  // per-line write and read bursts, and writes still waiting for their B
  // handshake, kept by the AXI4 memories
  int axi_wr_count[longint];
  int axi_rd_count[longint];
  int axi_wr_open[16];

  function automatic int beat_shift();
    return (cfg_line_bytes == 128) ? 2 : 1;
  endfunction

  int busy[32];
  int issued[32];
  longint unsigned last_acquire[32];

  // class methods are not inlined, which keeps the test code small
  class cmd_maker;
    // A client takes a command in a later time step than the one that queued
    // it, so a test and the client models may run in either order.
    static function void push(int client, cmd_t c);
      c.t_put = $time;
      cmd_q[client].push_back(c);
    endfunction

    static function cmd_t make(int client, int kind, bit [45:0] la, bit [31:0] wmask);
      return build(client_rng(client), kind, la, wmask);
    endfunction

    static function cmd_t build(rand_stream rng, int kind, bit [45:0] la, bit [31:0] wmask);
      cmd_t c;
      c.kind = kind;
      c.laddr = la;
      c.wmask = wmask;
      c.amo_op = 0;
      c.amo_size = 0;
      c.raw_op = 0;
      c.raw_gran = 0;
      c.raw_src = -1;
      for (int w = 0; w < 32; w++) begin
        c.data[w] = rng.next();
        c.be[w]   = 4'hF;
      end
      c.t_put = 0;
      return c;
    endfunction

    static function void put(int client, int kind, bit [45:0] la, bit [31:0] wmask);
      push(client, make(client, kind, la, wmask));
    endfunction

    static function void put_be(int client, int kind, bit [45:0] la, bit [31:0] wmask,
                                bit [3:0] be);
      cmd_t c = make(client, kind, la, wmask);
      for (int w = 0; w < 32; w++) c.be[w] = be;
      push(client, c);
    endfunction

    static function void put_word(int client, bit [45:0] la, int w, bit [31:0] value);
      cmd_t c = make(client, CMD_WRITE, la, 32'd1 << w);
      c.data[w] = value;
      push(client, c);
    endfunction

    // CAS compares against the lanes at word index XOR 4
    static function void put_amo(int client, bit [45:0] la, int w, bit [2:0] op, bit size,
                                 bit [63:0] opd, bit [63:0] cmpv);
      cmd_t c = make(client, CMD_AMO, la, size ? (32'd3 << w) : (32'd1 << w));
      c.amo_op = op;
      c.amo_size = size;
      c.data[w] = opd[31:0];
      c.data[w^4] = cmpv[31:0];
      if (size) begin
        c.data[w+1] = opd[63:32];
        c.data[(w+1)^4] = cmpv[63:32];
      end
      push(client, c);
    endfunction

    static function void put_raw(int client, bit [2:0] op, bit gran, bit [45:0] la,
                                 bit [31:0] wmask, int src, bit [2:0] amo_op, bit amo_size);
      cmd_t c = make(client, CMD_RAW, la, wmask);
      c.raw_op   = op;
      c.raw_gran = gran;
      c.raw_src  = src;
      c.amo_op   = amo_op;
      c.amo_size = amo_size;
      push(client, c);
    endfunction
  endclass

  function automatic cmd_t cmd_new(rand_stream rng, int kind, bit [45:0] la, bit [31:0] wmask);
    return cmd_maker::build(rng, kind, la, wmask);
  endfunction

  function automatic bit cmd_ready(int client);
    return cmd_q[client].size() > 0 && cmd_q[client][0].t_put < $time;
  endfunction

  // ---------------------------------------------------------------------------
  // Value history, for loads that may legally see an older value
  // ---------------------------------------------------------------------------
  typedef struct {
    longint    t;
    bit [31:0] v;
  } hist_t;
  hist_t hist[longint][$];

  // ---------------------------------------------------------------------------
  // Requests in flight
  // ---------------------------------------------------------------------------
  typedef struct {
    int        client;
    int        txn;
    bit [2:0]  op;
    bit        gran;
    bit [31:0] wmask;
    bit [45:0] laddr;
    bit [2:0]  amo_op;
    bit        amo_size;
    int        slice;
    int        trk;
    bit        pulled;
    bit        committed;
    bit        is_err;
    bit [3:0]  exp_err;
    bit [31:0] own_wait;
    int        inv_wait;
    bit [31:0] done;
    bit [31:0] exp_val[32];
    bit [31:0] got;
    bit        got_last;
    int        rsp_chunk;
    bit        pay_done;
    bit [31:0] pay_mask;
    bit [31:0] pay_val[32];
    bit [3:0]  pay_be[32];
    bit [31:0] cap_val[32];
    bit [31:0] cap_mask;
    bit [31:0] cap_pois;
    bit [31:0] cap_unspec;
    bit [31:0] cap_exact;
    bit [15:0] cap_gpois;
    bit        ids_done;
    bit [15:0] pay_pois;
    bit [31:0] wb_words;
    bit        wb_checked;
    bit        fill_err_ok;
    bit [31:0] undo_val[32];
    int        undo_own[32];
    bit [31:0] undo_mask;
    longint    t_sent;
    longint    t_acc;
    longint    t_commit;
    longint    acc_seq;
    int        older;
    bit        met_evict;
    bit [31:0] named_owners;
  } req_t;

  req_t reqs[int];
  int trk_req[int];
  // line of the last completed request of a tracker, for victim forwards that
  // leave after a ReqV miss has had its response
  bit [45:0] trk_gone[int];
  int pull_req[int];

  // Forwards expected from a committed request, kept per request. A slice
  // may give a tracker to a new request before the last response flit of
  // the old one has left, so the tracker alone does not name a request.
  typedef struct {
    int        dst;
    bit [2:0]  op;
    bit [45:0] laddr;
    bit [31:0] mask;
  } fexp_t;
  fexp_t fexp[int][$];

  // forwards delivered to a client and not yet answered
  typedef struct {
    int        slice;
    int        trk;
    bit [2:0]  op;
    bit [45:0] laddr;
    bit [31:0] mask;
    int        rk;
    bit [31:0] seen;
    bit [15:0] pois;
    longint    t;
    bit        mnt;
    bit        evict;
  } fout_t;
  fout_t fout[32][$];

  // per-test allowances for injected faults
  bit fill_err_line[longint];

  // Owned words that their owner drops without a writeback, keyed by line and
  // word. The owner answers the next revocation with NotOwner, and the home
  // must then store the word's granule poisoned.
  bit own_dropped[longint];

  // Owned words that their owner leaves out of its next FwdData, keyed by line
  // and word. A test arms a word with 1, and the owner sets 2 once it sent the
  // short answer. The home counts such an answer as complete and poisons the
  // word's granule wherever the word's data goes. A word armed with 3 or 5
  // turns the answer into FwdAck or InvAck, which carry no word. One armed
  // with 4 turns the FwdAck to a forwarded ReqO into FwdData.
  int fwd_short[longint];

  // Lines whose sharer answers its next Inv with FwdData instead of InvAck
  bit inv_data[longint];

  // Owned words whose granule their owner marks poisoned in its next FwdData
  // that carries them, as an owner that received the granule poisoned must
  bit fwd_mark[longint];

  // Owned words whose owner-ID copies a test corrupted through the array
  // backdoor, so that they vote for an ID of NUM_CLIENTS or more. The home
  // sends no forward or RvkO for such a word and takes it as answered
  // NotOwner. The model records the tracker of the last request that met one.
  bit own_vote_void[longint];
  int vote_void_trk = -1;

  // Words whose value is lost, after a short answer that gave them up. The
  // first value seen outside a poisoned granule is taken, and a write of every
  // byte defines it again.
  bit sh_unknown[longint];

  // Granules whose value in the home array or in memory is lost, keyed by
  // line and granule. A word read from the array there must come back
  // poisoned, and a write of every byte of the granule in one request clears
  // it.
  bit pois_gran[longint];

  // Words of a lost granule whose value is still defined, keyed by line and
  // word. A word left out of an owner's answer is stored as zero, and a read
  // must return it poisoned with the value the model holds.
  bit pois_exact[longint];

  function automatic bit gran_lost(bit [45:0] la, int w);
    return pois_gran.exists(wkey(la, w / 2));
  endfunction

  function automatic void gran_good(bit [45:0] la, int g);
    pois_gran.delete(wkey(la, g));
    pois_exact.delete(wkey(la, 2 * g));
    pois_exact.delete(wkey(la, 2 * g + 1));
  endfunction

  function automatic void gran_clear(bit [45:0] la, bit [31:0] full);
    for (int g = 0; g < 16; g++) if (full[2*g] && full[2*g+1]) gran_good(la, g);
  endfunction

  // Written data with its poison marks: a marked granule is lost, and an
  // unmarked one written whole is good again.
  function automatic void gran_store(bit [45:0] la, bit [31:0] words, bit [15:0] marks);
    for (int g = 0; g < 16; g++) begin
      if (marks[g] && (words[2*g] || words[2*g+1])) pois_gran[wkey(la, g)] = 1;
      else if (words[2*g] && words[2*g+1]) gran_good(la, g);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Maintenance command in progress, per slice
  // ---------------------------------------------------------------------------
  // A command is announced by the test before it writes MAINT_CMD and
  // withdrawn once the test has seen it done. While it runs, an RvkO to the
  // recorded owner of every owned word of a line in its scope, and with
  // invalidate an Inv to a recorded sharer, are expected from any tracker.
  localparam int MAINT_CLEAN = 1;
  localparam int MAINT_INV = 2;
  localparam int SCOPE_ADDR = 0;
  localparam int SCOPE_SETWAY = 1;
  localparam int SCOPE_ALL = 2;

  typedef struct {
    bit        active;
    int        action;
    int        scope;
    bit [45:0] laddr;
    int        set;
  } maint_t;
  maint_t maint[16];

  longint unsigned n_maint_fwd = 0;
  int maint_lines[longint];
  int inv_lines[longint];
  longint unsigned n_rvk_s[16];
  longint unsigned n_inv_s[16];
  longint unsigned n_fwd_s[16] = '{default: 0};
  longint unsigned n_commit_s[16] = '{default: 0};
  longint unsigned n_rej_s[16] = '{default: 0};

  // counters
  longint unsigned n_commit = 0;
  longint unsigned n_done = 0;
  longint unsigned n_fwd = 0;
  longint unsigned n_rvk = 0;
  longint unsigned n_inv = 0;
  longint unsigned n_evict_fwd = 0;
  longint unsigned n_evict_owned = 0;
  longint unsigned n_evict_shared = 0;
  longint unsigned n_evict_met_o = 0;
  longint unsigned n_evict_met_v = 0;
  longint unsigned n_evict_met = 0;
  longint unsigned n_accept = 0;
  longint unsigned n_order_meet = 0;

  // last eviction counted per tracker, so that the RvkO or Inv fan-out of
  // one victim counts once
  string evict_last[int];

  // Victim order. Every line that a commit may have installed stays in its
  // slice set until its eviction is seen. A V victim sends no RvkO or Inv
  // and stays too, so the count is an upper bound on the valid ways.
  typedef struct {
    bit [45:0] laddr;
    int        valid_ways;
    int        busy_ways;
    bit        blind;
  } victim_snap_t;
  victim_snap_t victim_snap[int];
  bit victim_lines[longint][longint];
  bit [1:0] victim_known[longint];
  longint unsigned n_victim_check = 0;
  longint unsigned n_victim_owned = 0;
  longint unsigned n_victim_clean = 0;
  longint unsigned n_victim_free = 0;
  longint unsigned n_victim_open = 0;
  longint unsigned n_local = 0;
  longint unsigned amo_n = 0;
  longint unsigned amo_first = 0;
  longint unsigned amo_last = 0;

  function automatic int rkey(int client, int txn);
    return client * 256 + txn;
  endfunction

  function automatic int tkey(int slice, int trk);
    return slice * 64 + trk;
  endfunction

  function automatic bit is_payload_op(bit [2:0] op);
    return op == REQ_WT || op == REQ_WTDATA || op == REQ_WB;
  endfunction

  // ---------------------------------------------------------------------------
  // Home function
  // ---------------------------------------------------------------------------
  // same fold and table as the design's shared header
  function automatic int home_of(bit [45:0] la);
    bit [ 3:0] fold = 0;
    bit [47:0] x = {2'b00, la};
    for (int i = 0; i < 12; i++) fold ^= x[i*4+:4];
    return int'(fold) % int'(cfg_slices);
  endfunction

  // ---------------------------------------------------------------------------
  // Client-side beliefs and owner-local accesses
  // ---------------------------------------------------------------------------
  int bel_own[longint];
  bit [31:0] bel_s[longint];
  bit [31:0] bel_own_line[longint];

  function automatic int in_flight();
    return reqs.num();
  endfunction

  // ---------------------------------------------------------------------------
  // Data-array backdoor
  // ---------------------------------------------------------------------------
  // Every data-bank RAM row is 256 data bits and 32 check bits. The doors
  // bound into the RAM wrappers register here and take commands from the
  // tests, which locate a line by searching for the words they wrote.
  localparam int DOOR_ROW_W = 288;
  localparam int DOOR_FIND = 0;
  localparam int DOOR_FLIP = 1;
  localparam int DOOR_READ = 2;

  typedef struct {
    int                  kind;
    bit [31:0]           pattern;
    int                  row;
    int                  pos;
    bit [DOOR_ROW_W-1:0] mask;
  } door_cmd_t;

  typedef struct {
    int door;
    int row;
    int pos;
  } door_hit_t;

  string door_path[$];
  door_cmd_t door_q[int][$];
  door_hit_t door_hits[$];
  bit [31:0] door_value;

  function automatic int door_register(string path, int depth);
    int id = door_path.size();
    door_path.push_back(path);
    door_q[id] = {};
    note($sformatf("data RAM door %0d: %s, %0d rows", id, path, depth));
    return id;
  endfunction

  function automatic void door_hit(int id, int row, int pos);
    door_hit_t h;
    h.door = id;
    h.row  = row;
    h.pos  = pos;
    door_hits.push_back(h);
  endfunction

  function automatic void door_push(int id, door_cmd_t c);
    door_q[id].push_back(c);
  endfunction

  // ---------------------------------------------------------------------------
  // Tag RAM backdoor
  // ---------------------------------------------------------------------------
  // Each tag RAM holds one group of ways of a slice. Its door registers under
  // the slice and group parsed from its path and flips single bits on demand.
  typedef struct {
    int row;
    int pos;
  } tag_flip_t;

  int tag_door_id[longint];
  int tag_door_width[int];
  tag_flip_t tag_door_q[int][$];

  // Sets refused with ERR_TAG_PAR, keyed by slice and set
  bit tpar_set[longint];

  function automatic int path_index(string path, string name);
    int n = name.len();
    for (int i = 0; i + n < path.len(); i++) begin
      if (path.substr(i, i + n - 1) == name && path[i+n] == "[") begin
        int v = 0;
        for (int j = i + n + 1; j < path.len() && path[j] != "]"; j++)
        v = v * 10 + int'(path[j] - "0");
        return v;
      end
    end
    return -1;
  endfunction

  function automatic void tag_door_register(string path, int width);
    int id = tag_door_width.size();
    longint key = (longint'(path_index(
        path, "g_slice"
    )) << 16) | longint'(path_index(
        path, "g_tag"
    ));
    tag_door_id[key] = id;
    tag_door_width[id] = width;
    tag_door_q[id] = {};
    note($sformatf("tag RAM door %0d: %s, %0d bits a row", id, path, width));
  endfunction

  function automatic longint tpar_key(int slice, int set);
    return (longint'(slice) << 32) | longint'(set);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model methods
  // ---------------------------------------------------------------------------
  // Static class methods are compiled once, where package functions would be
  // inlined at every call site of every client, slice and network instance.
  class ref_model;

    static function automatic void fail(string msg);
      errors++;
      $display("ERROR @%0d: %s", cycle, msg);
      if (errors >= cfg_max_errors) begin
        $display("TEST %s FAIL too many errors", cfg_test);
        $finish;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Shadow memory and home state
    // -------------------------------------------------------------------------
    static function automatic bit [31:0] sh_get(bit [45:0] laddr, int w);
      longint k = wkey(laddr, w);
      if (shadow.exists(k)) return shadow[k];
      return mem_init_word(laddr, w);
    endfunction

    static function automatic void sh_put(bit [45:0] laddr, int w, bit [31:0] v);
      if (!shadow.exists(wkey(laddr, w))) hist_note(laddr, w, mem_init_word(laddr, w), 0);
      shadow[wkey(laddr, w)] = v;
      hist_note(laddr, w, v, longint'(cycle));
      touched_lines[longint'(laddr)] = 1;
    endfunction

    // a word of unknown value takes the first value seen
    static function automatic void sh_adopt(bit [45:0] laddr, int w, bit [31:0] v);
      sh_unknown.delete(wkey(laddr, w));
      sh_put(laddr, w, v);
    endfunction

    // a word lost from an owner's answer reads as zero, poisoned where stored
    static function automatic void lost_zero(bit [45:0] laddr, int w, bit stored);
      sh_unknown.delete(wkey(laddr, w));
      sh_put(laddr, w, 32'd0);
      if (stored) begin
        pois_gran[wkey(laddr, w/2)] = 1;
        pois_exact[wkey(laddr, w)]  = 1;
      end
    endfunction

    static function automatic int own_get(bit [45:0] laddr, int w);
      longint k = wkey(laddr, w);
      if (owner.exists(k)) return owner[k];
      return -1;
    endfunction

    static function automatic void own_put(bit [45:0] laddr, int w, int c);
      longint k = wkey(laddr, w);
      touched_lines[longint'(laddr)] = 1;
      if (c < 0) begin
        if (owner.exists(k)) owner.delete(k);
      end else begin
        owner[k] = c;
      end
    endfunction

    static function automatic bit [31:0] shr_get(bit [45:0] laddr);
      if (sharers.exists(longint'(laddr))) return sharers[longint'(laddr)];
      return 0;
    endfunction

    static function automatic void shr_put(bit [45:0] laddr, bit [31:0] v);
      if (v == 0) begin
        if (sharers.exists(longint'(laddr))) sharers.delete(longint'(laddr));
      end else begin
        sharers[longint'(laddr)] = v;
      end
    endfunction

    static function automatic bit [63:0] amo_apply(bit [2:0] op, bit size, bit [63:0] old,
                                                   bit [63:0] opd, bit [63:0] cmp);
      bit [63:0] r;
      if (size == AMO_SIZE_32) begin
        bit [31:0] o = old[31:0], a = opd[31:0], c = cmp[31:0], n;
        case (op)
          AMO_SWAP: n = a;
          AMO_CAS:  n = (o == c) ? a : o;
          AMO_ADD:  n = o + a;
          AMO_SMIN: n = ($signed(o) < $signed(a)) ? o : a;
          AMO_SMAX: n = ($signed(o) > $signed(a)) ? o : a;
          AMO_UMIN: n = (o < a) ? o : a;
          AMO_UMAX: n = (o > a) ? o : a;
          default:  n = o;
        endcase
        r = {32'd0, n};
      end else begin
        case (op)
          AMO_SWAP: r = opd;
          AMO_CAS:  r = (old == cmp) ? opd : old;
          AMO_ADD:  r = old + opd;
          AMO_SMIN: r = ($signed(old) < $signed(opd)) ? old : opd;
          AMO_SMAX: r = ($signed(old) > $signed(opd)) ? old : opd;
          AMO_UMIN: r = (old < opd) ? old : opd;
          AMO_UMAX: r = (old > opd) ? old : opd;
          default:  r = old;
        endcase
      end
      return r;
    endfunction

    static function automatic bit [255:0] mem_beat(longint b);
      bit [255:0] d;
      bit [45:0] la = 46'(b >> beat_shift());
      int ch = int'(b & ((longint'(1) << beat_shift()) - 1));
      if (axi_mem.exists(b)) return axi_mem[b];
      for (int i = 0; i < 8; i++) d[32*i+:32] = mem_init_word(la, ch * 8 + i);
      return d;
    endfunction

    static function automatic bit [31:0] mem_peek_word(bit [45:0] la, int w);
      bit [255:0] d = mem_beat((longint'(la) << beat_shift()) | longint'(w / 8));
      return d[32*(w%8)+:32];
    endfunction

    static function automatic void push_cmd(int client, cmd_t c);
      cmd_maker::push(client, c);
    endfunction

    static function automatic bit client_idle(int client);
      return cmd_q[client].size() == 0 && busy[client] == 0;
    endfunction

    static function automatic void hist_note(bit [45:0] la, int w, bit [31:0] v, longint t);
      longint k = wkey(la, w);
      hist_t  h;
      h.t = t;
      h.v = v;
      hist[k].push_back(h);
      if (hist[k].size() > 256) void'(hist[k].pop_front());
    endfunction

    // v was the word's value at some time in [t0, now]
    static function automatic bit hist_ok(bit [45:0] la, int w, bit [31:0] v, longint t0);
      longint k = wkey(la, w);
      if (v == sh_get(la, w)) return 1;
      if (!hist.exists(k)) return 0;
      for (int i = 0; i < hist[k].size(); i++) begin
        longint next_t = (i + 1 < hist[k].size()) ? hist[k][i+1].t : longint'(cycle) + 1;
        if (hist[k][i].v == v && next_t > t0) return 1;
      end
      return 0;
    endfunction

    static function automatic string rname(int rk);
      if (!reqs.exists(rk)) return $sformatf("c%0d/t%0d", rk / 256, rk % 256);
      return $sformatf(
          "c%0d/t%0d op%0d L%0h m%0h",
          reqs[rk].client,
          reqs[rk].txn,
          reqs[rk].op,
          reqs[rk].laddr,
          reqs[rk].wmask
      );
    endfunction

    // -------------------------------------------------------------------------
    // Ingress checks, in the order the specification gives
    // -------------------------------------------------------------------------
    static function automatic bit [3:0] ingress_err(flit_t f, int slice);
      bit [ 2:0] op = f[REQ_OP_LSB+:3];
      bit        gran = f[REQ_GRAN_LSB];
      bit [31:0] wmask = f[REQ_WMASK_LSB+:32];
      bit [45:0] la = f[REQ_LADDR_LSB+:46];
      int        src = int'(f[REQ_SRC_LSB+:5]);
      bit [ 2:0] amo = f[REQ_AMO_LSB+:3];
      bit        asz = f[REQ_AMOSZ_LSB];
      bit [31:0] lm = line_mask();
      bit [45:0] hi = (cfg_laddr_w >= 46) ? 46'd0 : (la >> cfg_laddr_w);
      if (op == 3'd7) return ERR_OPCODE;
      if (src >= int'(cfg_clients)) return ERR_SRC;
      if (hi != 0) return ERR_ADDR;
      if (slice != home_of(la)) return ERR_SLICE;
      if (wmask == 0) return ERR_ZERO_MASK;
      if ((wmask & ~lm) != 0) return ERR_MASK_RANGE;
      if (gran == GRAN_LINE && wmask != lm) return ERR_GRAN_MASK;
      if (op == REQ_S && cfg_sharers_en == 0) return ERR_REQS_OFF;
      if (op == REQ_S && gran == GRAN_WORD) return ERR_REQS_WORD;
      if (op == REQ_WTDATA && amo == 3'd7) return ERR_AMO_OP;
      if (op == REQ_WTDATA) begin
        bit ok = 0;
        if (asz == AMO_SIZE_32) ok = ($countones(wmask) == 1);
        else for (int g = 0; g < 16; g++) if (wmask == (32'd3 << (2 * g))) ok = 1;
        if (!ok) return ERR_AMO_MASK;
      end
      return ERR_NONE;
    endfunction

    // -------------------------------------------------------------------------
    // Network observation: a client sends a request
    // -------------------------------------------------------------------------
    static function automatic void obs_req(int client, flit_t f, int slice);
      req_t r;
      int   rk;
      r.client      = int'(f[REQ_SRC_LSB+:5]);
      r.txn         = int'(f[REQ_TXN_LSB+:8]);
      r.op          = f[REQ_OP_LSB+:3];
      r.gran        = f[REQ_GRAN_LSB];
      r.wmask       = f[REQ_WMASK_LSB+:32];
      r.laddr       = f[REQ_LADDR_LSB+:46];
      r.amo_op      = f[REQ_AMO_LSB+:3];
      r.amo_size    = f[REQ_AMOSZ_LSB];
      r.slice       = slice;
      r.trk         = -1;
      r.t_sent      = longint'(cycle);
      r.t_acc       = -1;
      r.acc_seq     = -1;
      r.exp_err     = ingress_err(f, slice);
      r.is_err      = (r.exp_err != ERR_NONE);
      r.fill_err_ok = fill_err_line.exists(longint'(r.laddr));
      r.met_evict   = 0;
      r.rsp_chunk   = -1;
      if (r.is_err) n_rej_s[slice]++;
      if (r.client != client && r.exp_err != ERR_SRC)
        fail($sformatf("client %0d sent a request with source %0d", client, r.client));
      if (!r.is_err && (r.op == REQ_O || r.op == REQ_ODATA) && cfg_line_owners[r.client] &&
          !part_line_owner[r.client] && r.wmask != line_mask())
        fail($sformatf(
             "client %0d, a line-granular owner, sent op%0d naming %0h of line %0h, not every word (rule 13 of section 7)",
             r.client,
             r.op,
             r.wmask,
             r.laddr
             ));
      rk = rkey(r.client, r.txn);
      if (reqs.exists(rk))
        fail($sformatf("client %0d reused txn %0d while in flight", client, r.txn));
      reqs[rk] = r;
      note($sformatf("req %s exp_err %0d", rname(rk), r.exp_err));
    endfunction

    static function automatic void obs_req_accept(int client, flit_t f);
      int rk = rkey(int'(f[REQ_SRC_LSB+:5]), int'(f[REQ_TXN_LSB+:8]));
      int older = 0;
      if (!reqs.exists(rk)) return;
      // A set with a tag parity error refuses the request after its payload
      // pull. The test marks the set while the request can still be queued.
      if (reqs[rk].exp_err == ERR_NONE && tpar_set.exists(
              tpar_key(reqs[rk].slice, set_of(reqs[rk].laddr))
          ))
        reqs[rk].exp_err = ERR_TAG_PAR;
      foreach (reqs[j])
      if (j != rk && reqs[j].t_acc >= 0 && reqs[j].slice == reqs[rk].slice) older++;
      // a maintenance line operation on the line counts as an older request
      // with a bound below twice that of a request
      if (maint[reqs[rk].slice].active) older += 2;
      reqs[rk].t_acc   = longint'(cycle);
      reqs[rk].acc_seq = longint'(n_accept++);
      reqs[rk].older   = older;
      if (evict_open(reqs[rk].laddr)) evict_meet(rk);
    endfunction

    // -------------------------------------------------------------------------
    // Evictions of owned and shared lines
    // -------------------------------------------------------------------------
    // An eviction is open on a line while one of its RvkO or Inv is
    // unanswered. Every request accepted on the line meanwhile, or accepted
    // and not yet reported when it starts, meets it.
    static function automatic bit evict_open(bit [45:0] la);
      for (int c = 0; c < int'(cfg_clients); c++)
      foreach (fout[c][i]) if (fout[c][i].evict && fout[c][i].laddr == la) return 1;
      return 0;
    endfunction

    static function automatic void evict_meet(int rk);
      if (reqs[rk].met_evict || reqs[rk].exp_err != ERR_NONE) return;
      reqs[rk].met_evict = 1;
      n_evict_met++;
      if (reqs[rk].op == REQ_O || reqs[rk].op == REQ_ODATA) n_evict_met_o++;
      if (reqs[rk].op == REQ_V) n_evict_met_v++;
    endfunction

    static function automatic void evict_count(int slice, int trk, bit [2:0] op, bit [45:0] la,
                                               bit [45:0] miss_la, longint miss_t);
      int    tk = tkey(slice, trk);
      string key = $sformatf("%0d %0h %0h %0d", op, la, miss_la, miss_t);
      if (evict_last.exists(tk) && evict_last[tk] == key) return;
      evict_last[tk] = key;
      if (op == FWD_RVKO) n_evict_owned++;
      else n_evict_shared++;
      victim_check(slice, trk, op, la, miss_la);
      foreach (reqs[rk])
      if (reqs[rk].laddr == la && reqs[rk].t_acc >= 0 && !reqs[rk].committed) evict_meet(rk);
    endfunction

    // -------------------------------------------------------------------------
    // Victim order
    // -------------------------------------------------------------------------
    static function automatic longint victim_set(int slice, bit [45:0] la);
      return tpar_key(slice, set_of(la));
    endfunction

    static function automatic bit victim_owned(bit [45:0] la);
      for (int w = 0; w < int'(cfg_words); w++) if (own_get(la, w) >= 0) return 1;
      return 0;
    endfunction

    // Taken at every commit, because any commit can be the miss pass that
    // chose a victim. Busy ways are counted from every line of the set with
    // owned words or a request in flight, and from the last line of every
    // tracker, which can still hold a ReqV miss after its response.
    static function automatic void victim_note(int slice, int tk, bit [2:0] op, bit [45:0] la);
      longint key = victim_set(slice, la);
      victim_snap_t snap;
      bit held[longint];
      snap.laddr = la;
      snap.valid_ways = 0;
      snap.blind = maint[slice].active || tpar_set.num() != 0 || fill_err_line.num() != 0;

      if (victim_lines.exists(key))
        foreach (victim_lines[key][line]) begin
          if (line == longint'(la)) continue;
          snap.valid_ways++;
          if (victim_owned(46'(line))) held[line] = 1;
        end
      foreach (reqs[j])
      if (reqs[j].slice == slice && reqs[j].laddr != la && victim_set(slice, reqs[j].laddr) == key)
        held[longint'(reqs[j].laddr)] = 1;
      foreach (trk_gone[t])
      if (t / 64 == slice && trk_gone[t] != la && victim_set(slice, trk_gone[t]) == key)
        held[longint'(trk_gone[t])] = 1;
      snap.busy_ways  = held.num();
      victim_snap[tk] = snap;

      if (op == REQ_WB) return;
      victim_known.delete(longint'(la));
      if (!snap.blind && snap.valid_ways < int'(cfg_ways)) victim_known[longint'(la)] = 2'b11;
      else if (!snap.blind && snap.busy_ways < int'(cfg_ways)) victim_known[longint'(la)] = 2'b01;
      victim_lines[key][longint'(la)] = 1;
    endfunction

    // A fill read follows the miss pass, so it counts the misses for which
    // the last commit on the line knew a free way or an unheld way without
    // owned words.
    static function automatic void victim_fill(int slice, bit [45:0] la);
      if (!victim_known.exists(longint'(la))) return;
      if (victim_known[longint'(la)][1]) n_victim_free++;
      else n_victim_open++;
      victim_known.delete(longint'(la));
    endfunction

    // A valid victim is wrong while fewer lines than ways may sit in the set,
    // and a victim with owned words is wrong while fewer ways than that are
    // held or owned. Nothing is checked where a maintenance operation, a tag
    // parity drop or a fill error can have changed the set unseen.
    static function automatic void victim_check(int slice, int trk, bit [2:0] op, bit [45:0] la,
                                                bit [45:0] miss_la);
      int tk = tkey(slice, trk);
      int set = set_of(la);
      victim_snap_t snap;
      if (victim_lines.exists(victim_set(slice, la)))
        victim_lines[victim_set(slice, la)].delete(longint'(la));
      if (!victim_snap.exists(tk) || victim_snap[tk].laddr != miss_la) return;
      snap = victim_snap[tk];
      if (snap.blind || maint[slice].active) return;

      n_victim_check++;
      if (op == FWD_RVKO) n_victim_owned++;
      else n_victim_clean++;
      if (snap.valid_ways < int'(cfg_ways))
        fail($sformatf(
             "slice %0d miss of line %0h evicted line %0h of set %0d, a way was free (%0d lines at most)",
             slice,
             miss_la,
             la,
             set,
             snap.valid_ways
             ));
      else if (op == FWD_RVKO && snap.busy_ways < int'(cfg_ways))
        fail($sformatf(
             "slice %0d miss of line %0h evicted line %0h of set %0d with owned words, %0d ways at most held or owned",
             slice,
             miss_la,
             la,
             set,
             snap.busy_ways
             ));
    endfunction

    // -------------------------------------------------------------------------
    // Commit report
    // -------------------------------------------------------------------------
    static function automatic void add_fexp(int rk, int dst, bit [2:0] op, bit [45:0] la,
                                            bit [31:0] mask);
      fexp_t e;
      e.dst = dst;
      e.op = op;
      e.laddr = la;
      e.mask = mask;
      fexp[rk].push_back(e);
    endfunction

    static function automatic void commit(int slice, int trk, int src, int txn, bit [2:0] op,
                                          bit [45:0] la, bit [31:0] wmask);
      int rk = rkey(src, txn);
      int tk = tkey(slice, trk);
      bit [31:0] lm = line_mask();
      bit [31:0] own_by[int];
      bit [31:0] shr;
      bit self_owned = 0;
      n_commit++;
      n_commit_s[slice]++;
      checks++;
      if (!reqs.exists(rk)) begin
        fail($sformatf("slice %0d commit of c%0d/t%0d, no such request in flight", slice, src, txn
             ));
        return;
      end
      if (reqs[rk].committed) begin
        fail($sformatf("slice %0d second commit of %s", slice, rname(rk)));
        return;
      end
      if (reqs[rk].is_err || reqs[rk].exp_err == ERR_TAG_PAR) begin
        fail($sformatf(
             "slice %0d commit of %s, expected error %0d", slice, rname(rk), reqs[rk].exp_err));
        return;
      end
      if (reqs[rk].op != op || reqs[rk].laddr != la || reqs[rk].wmask != wmask || reqs[rk].slice != slice)
        fail($sformatf(
             "slice %0d commit fields op%0d L%0h m%0h differ from request %s at slice %0d",
             slice,
             op,
             la,
             wmask,
             rname(
                 rk
             ),
             reqs[rk].slice
             ));
      if (reqs[rk].pulled && reqs[rk].trk != trk)
        fail($sformatf(
             "commit of %s on tracker %0d, pulled on tracker %0d", rname(rk), trk, reqs[rk].trk));
      order_check(rk);
      reqs[rk].committed = 1;
      reqs[rk].trk       = trk;
      reqs[rk].t_commit  = longint'(cycle);
      trk_req[tk]        = rk;
      fexp[rk]           = {};
      if (trk_gone.exists(tk)) trk_gone.delete(tk);
      victim_note(slice, tk, op, la);

      // owners of the named words
      reqs[rk].named_owners = 0;
      for (int w = 0; w < int'(cfg_words); w++) begin
        if (wmask[w]) begin
          int o = own_get(la, w);
          if (o == src) self_owned = 1;
          if (o >= 0) own_by[o] = own_by.exists(o) ? (own_by[o] | (32'd1 << w)) : (32'd1 << w);
          if (o >= 0 && !own_vote_void.exists(wkey(la, w))) reqs[rk].named_owners[o] = 1'b1;
        end
      end

      if (op != REQ_WB && self_owned) begin
        reqs[rk].exp_err = ERR_OWNED;
        reqs[rk].done    = wmask;
        note($sformatf("commit %s: sender owns a named word", rname(rk)));
        return;
      end

      shr = shr_get(la);
      case (op)
        REQ_V: begin
          foreach (own_by[o]) add_fexp(rk, o, FWD_REQV, la, own_by[o]);
        end
        REQ_S: begin
          if (own_by.num() == 0) begin
            // plain share, performed at once
          end else if (own_by.num() == 1 && own_by[only_owner(
                  own_by
              )] == lm && cfg_s_capable[only_owner(
                  own_by
              )]) begin
            add_fexp(rk, only_owner(own_by), FWD_REQS, la, own_by[only_owner(own_by)]);
          end else begin
            foreach (own_by[o]) add_fexp(rk, o, FWD_RVKO, la, own_by[o]);
          end
        end
        REQ_WT, REQ_WTDATA, REQ_O, REQ_ODATA: begin
          bit [2:0] fop = (op == REQ_O) ? FWD_REQO : (op == REQ_ODATA) ? FWD_REQODATA : FWD_RVKO;
          bit [31:0] held[int];
          bit [31:0] bent = 0;
          bit full = 1;
          for (int w = 0; w < int'(cfg_words); w++) begin
            int o = own_get(la, w);
            if (o < 0) full = 0;
            else if (own_vote_void.exists(wkey(la, w))) bent[w] = 1'b1;
            else held[o] = held.exists(o) ? (held[o] | (32'd1 << w)) : (32'd1 << w);
          end
          // A line-granular owner of a fully owned line gives up every word it
          // holds, with RvkO unless the request names them all. A word whose
          // vote names no client is owned but held by nobody, so it stays
          // with its vote unless the request names it.
          foreach (own_by[o]) begin
            bit [31:0] mine = held.exists(o) ? held[o] : 32'd0;
            bit [31:0] named = own_by[o] & ~bent;
            if (full && cfg_line_owners[o] && named != 0 && mine != named) begin
              add_fexp(rk, o, FWD_RVKO, la, mine | (own_by[o] & bent));
              own_by[o] = mine | (own_by[o] & bent);
            end else begin
              add_fexp(rk, o, fop, la, own_by[o]);
            end
          end
          for (int c = 0; c < 32; c++) begin
            if (shr[c] && c != src) begin
              add_fexp(rk, c, FWD_INV, la, lm);
              reqs[rk].inv_wait++;
            end
          end
          shr_put(la, 0);
        end
        REQ_WB: begin
          // a word whose vote names no client is not the sender's to write
          for (int w = 0; w < int'(cfg_words); w++) begin
            if (wmask[w] && own_get(la, w) == src && !own_vote_void.exists(wkey(la, w))) begin
              reqs[rk].wb_words[w] = 1'b1;
              own_put(la, w, -1);
            end
          end
        end
        default: ;
      endcase

      foreach (own_by[o]) reqs[rk].own_wait |= own_by[o];
      vote_void_answer(rk);
      note($sformatf(
           "commit %s trk %0d own_wait %0h inv_wait %0d",
           rname(
               rk
           ),
           trk,
           reqs[rk].own_wait,
           reqs[rk].inv_wait
           ));
      try_perform(rk);
    endfunction

    // -------------------------------------------------------------------------
    // Same-client order
    // -------------------------------------------------------------------------
    // Requests of one client to one word are performed in acceptance order,
    // and the commit report gives the order of every word. An older request of
    // the client on a shared word must therefore have been reported first. One
    // that is refused at ingress or for tag parity is never reported.
    static function automatic void order_check(int rk);
      foreach (reqs[j]) begin
        if (j == rk || reqs[j].client != reqs[rk].client || reqs[j].laddr != reqs[rk].laddr)
          continue;
        if (reqs[j].slice != reqs[rk].slice || (reqs[j].wmask & reqs[rk].wmask) == 0) continue;
        if (reqs[j].acc_seq < 0 || reqs[j].acc_seq > reqs[rk].acc_seq) continue;
        if (reqs[j].is_err || reqs[j].exp_err == ERR_TAG_PAR) continue;
        n_order_meet++;
        checks++;
        if (!reqs[j].committed)
          fail($sformatf(
               "slice %0d reported %s before %s, which it accepted first from the client, on words %0h",
               reqs[rk].slice,
               rname(
                   rk
               ),
               rname(
                   j
               ),
               reqs[j].wmask & reqs[rk].wmask
               ));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Owned words voting for no client (own_vote_void)
    // -------------------------------------------------------------------------
    // Each such word leaves the expected forwards of the request and is
    // answered at once as by NotOwner: no data, unowned, its granule lost and
    // the request's copy poisoned, with zeros in the response and the array.
    // The recorded owner loses its claim too, because the home no longer
    // knows it. A forwarded ReqS that loses a word becomes RvkO, as a line
    // with several owners gets. Evictions and maintenance are followed at the
    // line's memory write (vote_void_written).
    static function automatic void vote_void_answer(int rk);
      bit [45:0] la = reqs[rk].laddr;
      for (int i = fexp[rk].size() - 1; i >= 0; i--) begin
        bit [31:0] lost = 0;
        if (fexp[rk][i].op == FWD_INV) continue;
        for (int w = 0; w < int'(cfg_words); w++)
        if (fexp[rk][i].mask[w] && own_vote_void.exists(wkey(la, w))) lost[w] = 1'b1;
        if (lost == 0) continue;
        for (int w = 0; w < int'(cfg_words); w++) begin
          if (lost[w]) begin
            own_vote_void.delete(wkey(la, w));
            bel_clr_own(fexp[rk][i].dst, la, 32'd1 << w);
            own_put(la, w, -1);
            lost_zero(la, w, 1);
            reqs[rk].cap_val[w]   = 32'd0;
            reqs[rk].cap_mask[w]  = 1'b1;
            reqs[rk].cap_pois[w]  = 1'b1;
            reqs[rk].cap_exact[w] = 1'b1;
            reqs[rk].own_wait[w]  = 1'b0;
          end
        end
        note($sformatf(
             "commit %s: words %0h of client %0d vote for no client",
             rname(
                 rk
             ),
             lost,
             fexp[rk][i].dst
             ));
        vote_void_trk = reqs[rk].trk;
        fexp[rk][i].mask &= ~lost;
        if (fexp[rk][i].op == FWD_REQS) fexp[rk][i].op = FWD_RVKO;
        if (fexp[rk][i].mask == 0) fexp[rk].delete(i);
      end
    endfunction

    // An eviction or maintenance operation that writes the line to memory has
    // taken every such word of it as answered NotOwner. The write carries the
    // word's granule with WUSER set, unless memory refused it, and the word
    // as zero.
    static function automatic void vote_void_written(bit [45:0] la);
      for (int w = 0; w < int'(cfg_words); w++) begin
        longint beat = (longint'(la) << beat_shift()) | longint'(w / 8);
        if (!own_vote_void.exists(wkey(la, w))) continue;
        checks++;
        if (!axi_werr.exists(longint'(la)) && (!axi_pois.exists(beat) || !axi_pois[beat][(w/2)%4]))
          fail($sformatf(
               "line %0h written to memory with granule %0d not poisoned, word %0d votes for no client",
               la,
               w / 2,
               w
               ));
        note($sformatf(
             "write of L%0h: word %0d of client %0d votes for no client", la, w, own_get(la, w)));
        own_vote_void.delete(wkey(la, w));
        bel_clr_own(own_get(la, w), la, 32'd1 << w);
        own_put(la, w, -1);
        lost_zero(la, w, 1);
      end
    endfunction

    static function automatic int only_owner(bit [31:0] m[int]);
      int k;
      void'(m.first(k));
      return k;
    endfunction

    // -------------------------------------------------------------------------
    // Performing a request on its words
    // -------------------------------------------------------------------------
    static function automatic void save_undo(int rk, int w);
      if (!reqs[rk].undo_mask[w]) begin
        reqs[rk].undo_mask[w] = 1'b1;
        reqs[rk].undo_val[w]  = sh_get(reqs[rk].laddr, w);
        reqs[rk].undo_own[w]  = own_get(reqs[rk].laddr, w);
      end
    endfunction

    static function automatic void try_perform(int rk);
      bit [45:0] la;
      bit [31:0] todo;
      bit ready_all;
      if (!reqs.exists(rk) || !reqs[rk].committed) return;
      if (reqs[rk].exp_err != ERR_NONE) return;
      la   = reqs[rk].laddr;
      todo = reqs[rk].wmask & ~reqs[rk].done;

      // ReqWB: check the payload against the owner's last value once both are here
      if (reqs[rk].op == REQ_WB) begin
        if (reqs[rk].pay_done && !reqs[rk].wb_checked) begin
          reqs[rk].wb_checked = 1;
          for (int w = 0; w < int'(cfg_words); w++) begin
            if (reqs[rk].wb_words[w]) begin
              checks++;
              if (!reqs[rk].pay_mask[w])
                fail($sformatf("%s payload lacks owned word %0d", rname(rk), w));
              else if (sh_unknown.exists(wkey(la, w)) && reqs[rk].pay_be[w] == 4'hF)
                sh_adopt(la, w, reqs[rk].pay_val[w]);
              else if (reqs[rk].pay_val[w] != sh_get(la, w) || reqs[rk].pay_be[w] != 4'hF)
                fail($sformatf(
                     "%s payload word %0d = %08h be %h, owner's last value %08h",
                     rname(
                         rk
                     ),
                     w,
                     reqs[rk].pay_val[w],
                     reqs[rk].pay_be[w],
                     sh_get(
                         la, w
                     )
                     ));
            end
          end
          reqs[rk].done = reqs[rk].wmask;
          gran_store(la, reqs[rk].wb_words, reqs[rk].pay_pois);
        end
        return;
      end

      if (reqs[rk].inv_wait > 0) return;
      if (is_payload_op(reqs[rk].op) && !reqs[rk].pay_done) return;

      // an atomic is performed as one unit
      if (reqs[rk].op == REQ_WTDATA) begin
        bit [63:0] old = 0, opd = 0, cmp = 0, nv;
        int w0 = -1;
        if ((todo & reqs[rk].own_wait) != 0) return;
        if (todo == 0) return;
        for (int w = 0; w < int'(cfg_words); w++) if (todo[w] && w0 < 0) w0 = w;
        old[31:0] = sh_get(la, w0);
        opd[31:0] = reqs[rk].pay_val[w0];
        cmp[31:0] = reqs[rk].pay_val[w0^4];
        if (reqs[rk].amo_size == AMO_SIZE_64) begin
          old[63:32] = sh_get(la, w0 + 1);
          opd[63:32] = reqs[rk].pay_val[w0+1];
          cmp[63:32] = reqs[rk].pay_val[(w0+1)^4];
        end
        nv = amo_apply(reqs[rk].amo_op, reqs[rk].amo_size, old, opd, cmp);
        save_undo(rk, w0);
        reqs[rk].exp_val[w0] = old[31:0];
        sh_put(la, w0, nv[31:0]);
        own_put(la, w0, -1);
        if (reqs[rk].amo_size == AMO_SIZE_64) begin
          save_undo(rk, w0 + 1);
          reqs[rk].exp_val[w0+1] = old[63:32];
          sh_put(la, w0 + 1, nv[63:32]);
          own_put(la, w0 + 1, -1);
        end
        // an operand of unknown value leaves the old value and the result unknown
        if (sh_unknown.exists(
                wkey(la, w0)
            ) || (reqs[rk].amo_size == AMO_SIZE_64 && sh_unknown.exists(
                wkey(la, w0 + 1)
            ))) begin
          reqs[rk].cap_unspec |= reqs[rk].wmask;
          for (int w = 0; w < int'(cfg_words); w++)
          if (reqs[rk].wmask[w]) sh_unknown[wkey(la, w)] = 1;
        end
        for (int w = 0; w < int'(cfg_words); w++)
        if (reqs[rk].wmask[w] && !reqs[rk].cap_mask[w] && pois_exact.exists(
                wkey(la, w)
            ) && gran_lost(
                la, w
            ))
          reqs[rk].cap_exact[w] = 1'b1;
        amo_poison(rk, w0);
        reqs[rk].done = reqs[rk].wmask;
        return;
      end

      for (int w = 0; w < int'(cfg_words); w++) begin
        if (todo[w] && !reqs[rk].own_wait[w]) begin
          bit [31:0] v = reqs[rk].cap_mask[w] ? reqs[rk].cap_val[w] : sh_get(la, w);
          if (!reqs[rk].cap_mask[w] && sh_unknown.exists(wkey(la, w)))
            reqs[rk].cap_unspec[w] = 1'b1;
          if (!reqs[rk].cap_mask[w] && pois_exact.exists(wkey(la, w)) && gran_lost(la, w))
            reqs[rk].cap_exact[w] = 1'b1;

          // A later write can clear the granule before the response leaves, so
          // its poison is taken when the word is read.
          if (!reqs[rk].cap_mask[w] && gran_lost(la, w)) reqs[rk].cap_gpois[w/2] = 1'b1;

          case (reqs[rk].op)
            REQ_V, REQ_S: reqs[rk].exp_val[w] = v;
            REQ_WT: begin
              save_undo(rk, w);
              sh_put(la, w, be_merge(
                     sh_get(
                         la, w
                     ),
                     reqs[rk].pay_val[w],
                     reqs[rk].pay_mask[w] ? reqs[rk].pay_be[w] : 4'h0
                     ));
              own_put(la, w, -1);
              if (reqs[rk].pay_mask[w] && reqs[rk].pay_be[w] == 4'hF)
                sh_unknown.delete(wkey(la, w));
            end
            REQ_O: begin
              save_undo(rk, w);
              own_put(la, w, reqs[rk].client);
            end
            REQ_ODATA: begin
              save_undo(rk, w);
              reqs[rk].exp_val[w] = v;
              own_put(la, w, reqs[rk].client);
            end
            default: ;
          endcase
          reqs[rk].done[w] = 1'b1;
        end
      end

      // whole granules with good data clear, marked ones are lost
      if (reqs[rk].op == REQ_WT) begin
        bit [31:0] full = 0;
        for (int w = 0; w < int'(cfg_words); w++) begin
          full[w] = reqs[rk].done[w] && reqs[rk].pay_mask[w] && reqs[rk].pay_be[w] == 4'hF &&
                    !reqs[rk].pay_pois[w / 2];
          if (reqs[rk].done[w] && reqs[rk].pay_mask[w] && reqs[rk].pay_pois[w/2])
            pois_gran[wkey(la, w/2)] = 1;
        end
        gran_clear(la, full);
      end

      if ((reqs[rk].op == REQ_O || reqs[rk].op == REQ_ODATA) && reqs[rk].done == reqs[rk].wmask &&
          !reqs[rk].ids_done) begin
        reqs[rk].ids_done = 1;
        owner_ids_written(rk);
      end

      if (reqs[rk].op == REQ_S && reqs[rk].done == reqs[rk].wmask && !reqs[rk].wb_checked) begin
        reqs[rk].wb_checked = 1;
        shr_put(la, shr_get(la) | (32'd1 << reqs[rk].client));
      end
    endfunction

    // The response takes the poison a granule had before the write, because
    // the flit has one poison bit for both words.
    static function automatic void freeze_poison(int rk, int g);
      if (gran_lost(reqs[rk].laddr, 2 * g) || reqs[rk].cap_pois[2*g] || reqs[rk].cap_pois[2*g+1])
        reqs[rk].cap_gpois[g] = 1'b1;
    endfunction

    // A poisoned operand poisons the granule. No atomic clears poison, not
    // even a 64-bit swap that writes the granule whole, and poison that its
    // own revocation answer brought stays as well.
    static function automatic void amo_poison(int rk, int w0);
      int g = w0 / 2;
      freeze_poison(rk, g);
      if (reqs[rk].pay_pois[g]) pois_gran[wkey(reqs[rk].laddr, g)] = 1;
    endfunction

    // ReqO and ReqO+data write the requester's ID into every byte of each
    // named word, so a granule whose two words are named is written whole.
    static function automatic void owner_ids_written(int rk);
      bit [45:0] la = reqs[rk].laddr;
      for (int g = 0; g < int'(cfg_words) / 2; g++) begin
        if (reqs[rk].wmask[2*g] && reqs[rk].wmask[2*g+1]) begin
          if (reqs[rk].op == REQ_ODATA) freeze_poison(rk, g);
          gran_good(la, g);
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Data pull and payloads
    // -------------------------------------------------------------------------
    static function automatic void obs_pull(int slice, flit_t f);
      int client = int'(f[RSP_CLIENT_LSB+:5]);
      int txn = int'(f[RSP_TXN_LSB+:8]);
      int trk = int'(f[RSP_TRK_LSB+:6]);
      int rk = rkey(client, txn);
      checks++;
      if (!reqs.exists(rk)) begin
        fail($sformatf("slice %0d DataPull for c%0d/t%0d, no such request", slice, client, txn));
        return;
      end
      if (!is_payload_op(
              reqs[rk].op
          ) || reqs[rk].is_err || reqs[rk].pulled || reqs[rk].slice != slice) begin
        fail($sformatf("slice %0d unexpected DataPull on tracker %0d for %s", slice, trk, rname(rk)
             ));
        return;
      end
      if (reqs[rk].committed && reqs[rk].trk != trk)
        fail($sformatf(
             "DataPull of %s names tracker %0d, committed on %0d", rname(rk), trk, reqs[rk].trk));
      if (f[RSP_WMASK_LSB+:32] != reqs[rk].wmask)
        fail($sformatf(
             "DataPull of %s carries wmask %0h, the request names %0h",
             rname(
                 rk
             ),
             f[RSP_WMASK_LSB+:32],
             reqs[rk].wmask
             ));
      reqs[rk].pulled = 1;
      reqs[rk].trk    = trk;
      pull_req[tkey(slice, trk)] = rk;
    endfunction

    static function automatic void obs_payload(int client, int slice, flit_t f);
      int trk = int'(f[DAT_TRK_LSB+:6]);
      int chunk = int'(f[DAT_CHUNK_LSB+:2]);
      bit [7:0] wval = f[DAT_WVAL_LSB+:8];
      int tk = tkey(slice, trk);
      int rk;
      checks++;
      if (!pull_req.exists(tk)) begin
        fail($sformatf(
             "client %0d payload for slice %0d tracker %0d without a DataPull", client, slice, trk
             ));
        return;
      end
      rk = pull_req[tk];
      if (!reqs.exists(rk) || reqs[rk].client != client) begin
        fail($sformatf(
             "client %0d payload for slice %0d tracker %0d belongs to another request",
             client,
             slice,
             trk
             ));
        return;
      end
      for (int i = 0; i < 8; i++) begin
        int w = chunk * 8 + i;
        reqs[rk].pay_val[w] = f[DAT_DATA_LSB+32*i+:32];

        // an atomic enables every byte of its word or pair and, for CAS, of
        // the compare lanes
        if (reqs[rk].op == REQ_WTDATA && (reqs[rk].wmask[w] || (reqs[rk].amo_op == AMO_CAS && reqs[rk].wmask[w^4]))) begin
          checks++;
          if (f[DAT_BE_LSB+4*i+:4] != 4'hF)
            fail($sformatf(
                 "%s payload be %h on word %0d, %s",
                 rname(
                     rk
                 ),
                 f[DAT_BE_LSB+4*i+:4],
                 w,
                 reqs[rk].wmask[w] ? "a named word" : "a compare lane"
                 ));
        end

        if (wval[i]) begin
          if (!reqs[rk].wmask[w])
            fail($sformatf("%s payload carries unnamed word %0d", rname(rk), w));
          if (f[DAT_POISON_LSB+i/2]) reqs[rk].pay_pois[w/2] = 1'b1;
          reqs[rk].pay_mask[w] = 1'b1;
          reqs[rk].pay_be[w]   = f[DAT_BE_LSB+4*i+:4];
        end
      end
      if (f[DAT_LAST_LSB]) begin
        reqs[rk].pay_done = 1;
        pull_req.delete(tk);
        try_perform(rk);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Forwards from a slice
    // -------------------------------------------------------------------------
    static function automatic void obs_fwd(int slice, flit_t f);
      bit    [ 2:0] op = f[FWD_OP_LSB+:3];
      int           dst = int'(f[FWD_DST_LSB+:5]);
      bit    [45:0] la = f[FWD_LADDR_LSB+:46];
      bit    [31:0] mask = f[FWD_WMASK_LSB+:32];
      int           trk = int'(f[FWD_TRK_LSB+:6]);
      int           tk = tkey(slice, trk);
      fout_t        o;
      int           matched = 0;
      n_fwd++;
      n_fwd_s[slice]++;
      checks++;
      if (op == FWD_RVKO) begin
        n_rvk++;
        n_rvk_s[slice]++;
      end
      if (op == FWD_INV) begin
        n_inv++;
        n_inv_s[slice]++;
        inv_lines[longint'(la)] = inv_lines.exists(longint'(la)) ? inv_lines[longint'(la)] + 1 : 1;
      end
      o.slice = slice;
      o.trk = trk;
      o.op = op;
      o.laddr = la;
      o.mask = mask;
      o.rk = -1;
      o.seen = 0;
      o.pois = 0;
      o.mnt = 0;
      o.evict = 0;
      o.t = longint'(cycle);

      // no forward or RvkO may name a word whose vote gives no client
      if (op != FWD_INV) begin
        for (int w = 0; w < int'(cfg_words); w++) begin
          if (mask[w] && own_vote_void.exists(wkey(la, w))) begin
            fail($sformatf(
                 "slice %0d sent op%0d to client %0d for line %0h word %0d, whose vote names no client",
                 slice,
                 op,
                 dst,
                 la,
                 w
                 ));
            return;
          end
        end
      end

      // A request sends no forward or RvkO to an owner none of whose words it
      // names, also when every word of its line is owned (section 6.4).
      if (op != FWD_INV && trk_req.exists(
              tk
          ) && reqs.exists(
              trk_req[tk]
          ) && !maint_in_scope(
              slice, la
          )) begin
        int rk = trk_req[tk];
        if (reqs[rk].committed && reqs[rk].laddr == la && !reqs[rk].named_owners[dst]) begin
          fail($sformatf(
               "slice %0d sent op%0d mask %0h to client %0d for %s, which names no word the client owns",
               slice,
               op,
               mask,
               dst,
               rname(
                   rk
               )
               ));
          return;
        end
      end

      if (trk_req.exists(tk) && fexp.exists(trk_req[tk])) begin
        int rk = trk_req[tk];
        foreach (fexp[rk][i]) begin
          if (!matched && fexp[rk][i].dst == dst && fexp[rk][i].op == op && fexp[rk][i].laddr == la &&
              (mask & ~fexp[rk][i].mask) == 0 && mask != 0) begin
            fexp[rk][i].mask &= ~mask;
            if (fexp[rk][i].mask == 0 || op == FWD_INV) fexp[rk].delete(i);
            matched = 1;
          end
        end
      end
      if (matched && trk_req.exists(tk)) o.rk = trk_req[tk];

      // eviction of another line of the same set by a miss
      // A tracker that finished its request can run a maintenance operation
      // next, which the commit report does not show, so its last line only
      // explains a forward that no running command can have sent.
      if (!matched && ((trk_req.exists(
              tk
          ) && reqs.exists(
              trk_req[tk]
          )) || (trk_gone.exists(
              tk
          ) && !maint_in_scope(
              slice, la
          )))) begin
        bit [45:0] miss_la = (trk_req.exists(
            tk
        ) && reqs.exists(
            trk_req[tk]
        )) ? reqs[trk_req[tk]].laddr : trk_gone[tk];
        if (miss_la != la && set_of(miss_la) == set_of(la)) begin
          if (op == FWD_RVKO) begin
            bit ok = 1;
            bit [31:0] owned = 0;
            for (int w = 0; w < int'(cfg_words); w++) begin
              if (mask[w] && own_get(la, w) != dst) ok = 0;
              if (own_get(la, w) == dst && !own_vote_void.exists(wkey(la, w))) owned[w] = 1'b1;
            end
            if (ok) matched = 2;
            if (ok && mask != owned)
              fail($sformatf(
                   "slice %0d eviction RvkO to client %0d line %0h names words %0h, the client owns %0h",
                   slice,
                   dst,
                   la,
                   mask,
                   owned
                   ));
          end else if (op == FWD_INV) begin
            if (shr_get(la) [dst]) begin
              matched = 2;
              shr_put(la, shr_get(la) & ~(32'd1 << dst));
            end
          end
        end
        if (matched == 2) begin
          bit miss_open = trk_req.exists(tk) && reqs.exists(trk_req[tk]);
          n_evict_fwd++;
          o.evict = 1;
          evict_count(slice, trk, op, la, miss_la, miss_open ? reqs[trk_req[tk]].t_acc : -1);
        end
      end

      if (!matched && maint_fwd_ok(slice, op, dst, la, mask)) begin
        matched = 3;
        n_maint_fwd++;
        o.mnt = 1;
        maint_lines[longint'(la)] = maint_lines.exists(longint'(la)) ?
            maint_lines[longint'(la)] + 1 : 1;
      end

      if (!matched) begin
        fail($sformatf(
             "slice %0d unexpected forward op%0d to client %0d line %0h mask %0h tracker %0d",
             slice,
             op,
             dst,
             la,
             mask,
             trk
             ));
        return;
      end
      note($sformatf(
           "fwd s%0d trk%0d op%0d -> c%0d L%0h m%0h %s",
           slice,
           trk,
           op,
           dst,
           la,
           mask,
           matched == 2 ? "evict" : matched == 3 ? "maintenance" : ""
           ));
      fout[dst].push_back(o);
    endfunction

    // -------------------------------------------------------------------------
    // Maintenance forwards
    // -------------------------------------------------------------------------
    static function automatic bit maint_in_scope(int slice, bit [45:0] la);
      if (!maint[slice].active) return 0;
      case (maint[slice].scope)
        SCOPE_ADDR:   return la == maint[slice].laddr;
        SCOPE_SETWAY: return set_of(la) == maint[slice].set;
        default:      return 1;
      endcase
    endfunction

    // RvkO names exactly the words dst owns in the line, Inv goes to a sharer
    // and only for invalidate
    static function automatic bit maint_fwd_ok(int slice, bit [2:0] op, int dst, bit [45:0] la,
                                               bit [31:0] mask);
      bit [31:0] owned = 0;
      if (!maint_in_scope(slice, la)) return 0;
      if (op == FWD_RVKO) begin
        for (int w = 0; w < int'(cfg_words); w++)
        if (own_get(la, w) == dst && !own_vote_void.exists(wkey(la, w))) owned[w] = 1'b1;
        return owned != 0 && owned == mask;
      end
      if (op == FWD_INV && maint[slice].action == MAINT_INV && shr_get(la) [dst]) begin
        shr_put(la, shr_get(la) & ~(32'd1 << dst));
        return 1;
      end
      return 0;
    endfunction

    // -------------------------------------------------------------------------
    // Answers from clients
    // -------------------------------------------------------------------------
    static function automatic int find_fout(int client, int slice, int trk, bit inv);
      foreach (fout[client][i]) begin
        if (fout[client][i].slice == slice && fout[client][i].trk == trk && ((fout[client][i].op == FWD_INV) == inv))
          return i;
      end
      return -1;
    endfunction

    // the owner gave up or reported words; w is answered with value v when has_v
    static function automatic void answer_word(int client, fout_t o, int w, bit has_v, bit [31:0] v,
                                               bit keeps, bit pz);
      bit [45:0] la = o.laddr;
      int rk = o.rk;
      // An owner keeps the word after a forwarded ReqV and can write it again
      // before its answer reaches the link, so the answer carries a value the
      // word held at some time after the forward left the slice.
      if (has_v) begin
        checks++;
        if (sh_unknown.exists(wkey(la, w))) sh_adopt(la, w, v);
        else if (o.op == FWD_REQV && !hist_ok(la, w, v, o.t))
          fail($sformatf(
               "client %0d answered forward op%0d line %0h word %0d with %08h, not held since cycle %0d",
               client,
               o.op,
               la,
               w,
               v,
               o.t
               ));
        else if (o.op != FWD_REQV && v != sh_get(la, w))
          fail($sformatf(
               "client %0d answered forward op%0d line %0h word %0d with %08h, its last value is %08h",
               client,
               o.op,
               la,
               w,
               v,
               sh_get(
                   la, w
               )
               ));
      end
      if (o.op != FWD_REQV) begin
        if (own_get(la, w) == client) own_put(la, w, -1);
      end
      if (o.op == FWD_REQS && keeps) shr_put(la, shr_get(la) | (32'd1 << client));
      if (rk >= 0 && reqs.exists(rk) && reqs[rk].laddr == la) begin
        reqs[rk].cap_val[w]  = (has_v && o.op == FWD_REQV) ? v : sh_get(la, w);
        reqs[rk].cap_mask[w] = 1'b1;
        reqs[rk].cap_pois[w] = has_v && pz;
        reqs[rk].own_wait[w] = 1'b0;
      end
    endfunction

    static function automatic void inv_counted(fout_t o);
      if (o.rk >= 0 && reqs.exists(o.rk) && reqs[o.rk].inv_wait > 0) begin
        reqs[o.rk].inv_wait--;
        try_perform(o.rk);
      end
    endfunction

    static function automatic void obs_cli_rsp(int client, int slice, flit_t f);
      bit    [3:0] op = f[RSP_OP_LSB+:4];
      int          trk = int'(f[RSP_TRK_LSB+:6]);
      int          i;
      fout_t       o;
      checks++;
      i = find_fout(client, slice, trk, op == RSP_INVACK);
      if (i < 0 && op == RSP_INVACK) i = find_fout(client, slice, trk, 0);
      if (i < 0) begin
        fail($sformatf(
             "client %0d answer op%0d to slice %0d tracker %0d without a forward",
             client,
             op,
             slice,
             trk
             ));
        return;
      end
      o = fout[client][i];
      fout[client].delete(i);
      note($sformatf("answer c%0d -> s%0d trk%0d rsp op%0d L%0h", client, slice, trk, op, o.laddr));
      if ((op == RSP_FWDACK || op == RSP_NOTOWNER) && f[RSP_WMASK_LSB+:32] != o.mask)
        fail($sformatf(
             "client %0d answer op%0d carries wmask %0h, the forward names %0h",
             client,
             op,
             f[RSP_WMASK_LSB+:32],
             o.mask
             ));
      case (op)
        RSP_INVACK: begin
          if (f[RSP_WMASK_LSB+:32] != 32'd0)
            fail($sformatf("client %0d sent InvAck with a non-zero wmask", client));
          if (o.op == FWD_INV) begin
            inv_counted(o);
          end else begin
            // counted as the answer of the forward, with none of its data
            note($sformatf(
                 "answer c%0d -> s%0d trk%0d InvAck for op%0d L%0h",
                 client,
                 slice,
                 trk,
                 o.op,
                 o.laddr
                 ));
            if (o.op == FWD_REQO) begin
              for (int w = 0; w < int'(cfg_words); w++)
              if (o.mask[w]) answer_word(client, o, w, 0, 0, 0, 0);
            end else begin
              ack_for_data(client, o);
            end
            if (o.rk >= 0) try_perform(o.rk);
          end
        end
        RSP_FWDACK: begin
          if (o.op == FWD_REQO) begin
            for (int w = 0; w < int'(cfg_words); w++)
            if (o.mask[w]) answer_word(client, o, w, 0, 0, 0, 0);
          end else begin
            ack_for_data(client, o);
          end
          if (o.rk >= 0) try_perform(o.rk);
        end
        RSP_NOTOWNER: begin
          // shn_mesi_tu answers a forward that moves ownership of part of a
          // line NotOwner without a snoop (section 2.2). Only a word whose vote
          // names no client leaves such a forward to a MESI owner, and its L1
          // then keeps a copy that the home no longer records.
          bit refused = client_kind[client] == KIND_MESI && o.op != FWD_REQV &&
              (o.mask & line_mask()) != line_mask();
          if (refused) begin
            note($sformatf("MESI unit %0d refused op%0d L%0h m%0h", client, o.op, o.laddr, o.mask));
            bel_clr_own(client, o.laddr, line_mask());
          end
          for (int w = 0; w < int'(cfg_words); w++) begin
            if (o.mask[w] && own_get(o.laddr, w) == client) begin
              if (own_dropped.exists(wkey(o.laddr, w))) own_dropped.delete(wkey(o.laddr, w));
              else if (!refused)
                fail(
                    $sformatf(
                    "client %0d answered NotOwner for line %0h word %0d it owns", client, o.laddr, w
                    ));
            end
            if (o.mask[w]) begin
              // Even after a forwarded ReqV the words are given up, and they
              // are stored poisoned as zero.
              lost_zero(o.laddr, w, 1);
              answer_word(client, o, w, 0, 0, 0, 0);
              if (own_get(o.laddr, w) == client) own_put(o.laddr, w, -1);
              if (o.rk >= 0 && reqs.exists(o.rk) && reqs[o.rk].laddr == o.laddr) begin
                reqs[o.rk].cap_pois[w]  = 1'b1;
                reqs[o.rk].cap_exact[w] = 1'b1;
              end
            end
          end
          if (o.rk >= 0) try_perform(o.rk);
        end
        default: fail($sformatf("client %0d sent RSP op%0d", client, op));
      endcase
    endfunction

    // A word left out of an answer is zero and poisoned with its granule in
    // the response, and in the array where the request writes the word's data
    // there. Only a forwarded ReqV leaves it with its owner. A ReqO needs no
    // data for its named words, and a ReqWT none for a word it writes in
    // every byte. A ReqO+data stores the poison in a granule of which it names
    // one word, and its owner IDs cover a granule that it names whole.
    static function automatic void short_poison(fout_t o, int w);
      bit stored = (o.op != FWD_REQV);
      if (o.rk >= 0 && reqs.exists(o.rk) && reqs[o.rk].laddr == o.laddr) begin
        case (reqs[o.rk].op)
          REQ_O: if (reqs[o.rk].wmask[w]) stored = 0;
          REQ_ODATA: if (reqs[o.rk].wmask[w] && reqs[o.rk].wmask[w^1]) stored = 0;
          REQ_WT: if (reqs[o.rk].pay_mask[w] && reqs[o.rk].pay_be[w] == 4'hF) stored = 0;
          default: ;
        endcase
        if (reqs[o.rk].op != REQ_O || !reqs[o.rk].wmask[w]) reqs[o.rk].cap_gpois[w/2] = 1'b1;
        reqs[o.rk].cap_val[w]   = 32'd0;
        reqs[o.rk].cap_exact[w] = 1'b1;
      end
      if (o.op != FWD_REQV) lost_zero(o.laddr, w, stored);
    endfunction

    // FwdAck or InvAck to a forward that wants data is an answer of the wrong
    // kind. It counts, and it stands for every named word with none of their
    // data.
    static function automatic void ack_for_data(int client, fout_t o);
      bit armed = 1;
      bit any = 0;
      for (int w = 0; w < int'(cfg_words); w++) begin
        longint key = wkey(o.laddr, w);
        bit left = fwd_short.exists(key) && fwd_short[key] == 2;
        if (o.mask[w] && left) any = 1;
        if (o.mask[w] && own_get(o.laddr, w) == client && !left) armed = 0;
      end
      if (!armed || !any)
        fail($sformatf("client %0d answered forward op%0d without data", client, o.op));
      note(
          $sformatf(
          "answer c%0d -> s%0d trk%0d no data for op%0d L%0h", client, o.slice, o.trk, o.op, o.laddr
          ));
      for (int w = 0; w < int'(cfg_words); w++) begin
        if (o.mask[w]) begin
          fwd_short.delete(wkey(o.laddr, w));
          answer_word(client, o, w, 0, 0, 0, 0);
          if (o.mnt) lost_zero(o.laddr, w, 1);
          else short_poison(o, w);
        end
      end
    endfunction

    static function automatic void obs_cli_dat(int client, int slice, flit_t f);
      bit [2:0] op = f[DAT_OP_LSB+:3];
      int       trk = int'(f[DAT_TRK_LSB+:6]);
      int       chunk = int'(f[DAT_CHUNK_LSB+:2]);
      bit [7:0] wval = f[DAT_WVAL_LSB+:8];
      int       i;
      if (op == DAT_PAYLOAD) begin
        obs_payload(client, slice, f);
        return;
      end
      checks++;
      if (op != DAT_FWDDATA) begin
        fail($sformatf("client %0d sent DAT op%0d", client, op));
        return;
      end
      i = find_fout(client, slice, trk, 0);
      if (i < 0) i = find_fout(client, slice, trk, 1);
      if (i < 0) begin
        fail(
            $sformatf(
            "client %0d forward data to slice %0d tracker %0d without a forward", client, slice, trk
            ));
        return;
      end

      // FwdData to an Inv counts as its InvAck, and its data is not used
      if (fout[client][i].op == FWD_INV) begin
        for (int k = 0; k < 8; k++)
        if (wval[k] && !fout[client][i].mask[chunk*8+k])
          fail($sformatf("client %0d forward data carries unnamed word %0d", client, chunk * 8 + k
               ));
        if (f[DAT_LAST_LSB]) begin
          fout_t o = fout[client][i];
          note($sformatf(
               "answer c%0d -> s%0d trk%0d FwdData for Inv L%0h", client, slice, trk, o.laddr));
          fout[client].delete(i);
          inv_counted(o);
        end
        return;
      end

      for (int k = 0; k < 8; k++) begin
        int w = chunk * 8 + k;
        if (wval[k]) begin
          if (!fout[client][i].mask[w])
            fail($sformatf("client %0d forward data carries unnamed word %0d", client, w));
          fout[client][i].seen[w] = 1'b1;
          answer_word(client, fout[client][i], w, 1, f[DAT_DATA_LSB+32*k+:32], f[DAT_KEEPS_LSB],
                      f[DAT_POISON_LSB+k/2]);
          if (f[DAT_POISON_LSB+k/2]) fout[client][i].pois[w/2] = 1'b1;
        end
      end
      if (f[DAT_LAST_LSB]) begin
        fout_t o = fout[client][i];
        note($sformatf("answer c%0d -> s%0d trk%0d FwdData L%0h", client, slice, trk, o.laddr));
        // data that leaves its owner takes its poison marks to the array
        if (o.op != FWD_REQV) gran_store(o.laddr, o.seen, o.pois);
        // named words without data count as not owned, unless the test had
        // the owner leave them out
        for (int w = 0; w < int'(cfg_words); w++) begin
          // a forwarded ReqO needs no data, so its FwdData loses no word
          if (o.mask[w] && !o.seen[w] && o.op == FWD_REQO) begin
            answer_word(client, o, w, 0, 0, 0, 0);
            continue;
          end
          if (o.mask[w] && !o.seen[w]) begin
            longint key = wkey(o.laddr, w);
            bit short_word = fwd_short.exists(key) && fwd_short[key] == 2;
            if (short_word) fwd_short.delete(key);
            else if (own_get(o.laddr, w) == client)
              fail($sformatf("client %0d forward data left out word %0d it owns", client, w));
            answer_word(client, o, w, 0, 0, 0, 0);
            if (short_word) begin
              note($sformatf(
                   "answer c%0d -> s%0d trk%0d left out L%0h word %0d",
                   client,
                   slice,
                   trk,
                   o.laddr,
                   w
                   ));
              // a maintenance line operation stores the word poisoned
              if (o.mnt) lost_zero(o.laddr, w, 1);
              else short_poison(o, w);
            end
          end
        end
        fout[client].delete(i);
        if (o.rk >= 0) try_perform(o.rk);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Responses from a slice
    // -------------------------------------------------------------------------
    static function automatic void complete(int rk);
      int tk;
      checks++;
      if (!reqs[rk].is_err && reqs[rk].exp_err != ERR_FILL && reqs[rk].exp_err != ERR_TAG_PAR) begin
        if (!reqs[rk].committed) fail($sformatf("%s answered without a commit report", rname(rk)));
      end
      if (reqs[rk].committed) begin
        tk = tkey(reqs[rk].slice, reqs[rk].trk);
        if (fexp.exists(rk)) begin
          foreach (fexp[rk][i])
          fail($sformatf(
               "%s completed without forward op%0d to client %0d mask %0h",
               rname(
                   rk
               ),
               fexp[rk][i].op,
               fexp[rk][i].dst,
               fexp[rk][i].mask
               ));
          fexp.delete(rk);
        end
        if (trk_req.exists(tk) && trk_req[tk] == rk) begin
          trk_req.delete(tk);
          trk_gone[tk] = reqs[rk].laddr;
        end
      end
      n_done++;
      reqs.delete(rk);
    endfunction

    static function automatic void undo(int rk);
      for (int w = 0; w < 32; w++) begin
        if (reqs[rk].undo_mask[w]) begin
          sh_put(reqs[rk].laddr, w, reqs[rk].undo_val[w]);
          own_put(reqs[rk].laddr, w, reqs[rk].undo_own[w]);
        end
      end
    endfunction

    // The flit has one poison bit for both words of a granule. It is set when
    // either word was read from a lost granule, or was taken from an answer
    // that marked it and is carried by the response.
    static function automatic bit pois_expected(int rk, int w, bit [31:0] carried);
      bit [31:0] marked = reqs[rk].cap_mask & reqs[rk].cap_pois & carried;
      return reqs[rk].cap_gpois[w/2] || marked[w] || marked[w^1];
    endfunction

    static function automatic void obs_home_rsp(int slice, flit_t f);
      bit [3:0] op = f[RSP_OP_LSB+:4];
      int       client = int'(f[RSP_CLIENT_LSB+:5]);
      int       txn = int'(f[RSP_TXN_LSB+:8]);
      bit [3:0] err = f[RSP_ERR_LSB+:4];
      int       rk = rkey(client, txn);
      checks++;
      if (op == RSP_PULL) begin
        obs_pull(slice, f);
        return;
      end
      if (!reqs.exists(rk)) begin
        fail($sformatf(
             "slice %0d response op%0d to c%0d/t%0d, no such request", slice, op, client, txn));
        return;
      end

      // every final RSP repeats the request's word mask
      checks++;
      if (f[RSP_WMASK_LSB+:32] != reqs[rk].wmask)
        fail($sformatf(
             "slice %0d response op%0d for %s carries wmask %0h, the request names %0h",
             slice,
             op,
             rname(
                 rk
             ),
             f[RSP_WMASK_LSB+:32],
             reqs[rk].wmask
             ));
      if (op != RSP_ERR && err != ERR_NONE)
        fail($sformatf(
             "slice %0d response op%0d for %s carries error code %0d", slice, op, rname(rk), err));

      if (op == RSP_ERR) begin
        if (err == ERR_FILL && reqs[rk].fill_err_ok && reqs[rk].op != REQ_V && reqs[rk].exp_err == ERR_NONE) begin
          undo(rk);
        end else if (err != reqs[rk].exp_err) begin
          fail($sformatf(
               "slice %0d RspErr %0d for %s, expected error %0d",
               slice,
               err,
               rname(
                   rk
               ),
               reqs[rk].exp_err
               ));
        end
        complete(rk);
        return;
      end
      if (reqs[rk].exp_err != ERR_NONE) begin
        fail($sformatf(
             "slice %0d response op%0d for %s, expected RspErr %0d",
             slice,
             op,
             rname(
                 rk
             ),
             reqs[rk].exp_err
             ));
        complete(rk);
        return;
      end
      case (op)
        RSP_RSPO:  if (reqs[rk].op != REQ_O) fail($sformatf("RspO for %s", rname(rk)));
        RSP_RSPWT: if (reqs[rk].op != REQ_WT) fail($sformatf("RspWT for %s", rname(rk)));
        RSP_RSPWB: if (reqs[rk].op != REQ_WB) fail($sformatf("RspWB for %s", rname(rk)));
        default:   fail($sformatf("slice %0d sent RSP op%0d", slice, op));
      endcase
      if (reqs[rk].done != reqs[rk].wmask)
        fail($sformatf(
             "slice %0d response op%0d for %s before its words were performed (done %0h, waiting on %s)",
             slice,
             op,
             rname(
                 rk
             ),
             reqs[rk].done,
             reqs[rk].inv_wait > 0 ? "InvAcks" : reqs[rk].own_wait != 0 ? "owner answers" : "payload"
             ));
      complete(rk);
    endfunction

    static function automatic void obs_home_dat(int slice, flit_t f);
      bit [ 2:0] op = f[DAT_OP_LSB+:3];
      int        client = int'(f[DAT_CLIENT_LSB+:5]);
      int        txn = int'(f[DAT_TXN_LSB+:8]);
      int        chunk = int'(f[DAT_CHUNK_LSB+:2]);
      bit [ 7:0] wval = f[DAT_WVAL_LSB+:8];
      bit [ 3:0] poison = f[DAT_POISON_LSB+:4];
      int        rk = rkey(client, txn);
      bit [ 2:0] want;
      bit [31:0] exp_words;
      checks++;
      if (!reqs.exists(rk)) begin
        fail($sformatf(
             "slice %0d data response op%0d to c%0d/t%0d, no such request", slice, op, client, txn
             ));
        return;
      end
      if (reqs[rk].exp_err != ERR_NONE) begin
        fail($sformatf(
             "slice %0d data response for %s, expected RspErr %0d",
             slice,
             rname(
                 rk
             ),
             reqs[rk].exp_err
             ));
        complete(rk);
        return;
      end
      case (reqs[rk].op)
        REQ_V:      want = DAT_RSPV;
        REQ_S:      want = DAT_RSPS;
        REQ_ODATA:  want = DAT_RSPODATA;
        REQ_WTDATA: want = DAT_RSPWTDATA;
        default:    want = 3'd7;
      endcase
      if (op != want) fail($sformatf("slice %0d data response op%0d for %s", slice, op, rname(rk)));
      exp_words = (reqs[rk].op == REQ_S) ? line_mask() : reqs[rk].wmask;
      if (op == DAT_RSPWTDATA) begin
        amo_n++;
        if (amo_n == 1) amo_first = cycle;
        amo_last = cycle;
      end

      // One flit per chunk that holds a named word, in ascending chunk
      // order, with every byte of a carried word enabled and last on the
      // final flit only.
      begin
        int last_chunk = -1;
        for (int k = 0; k < int'(cfg_line_bytes) / 32; k++)
        if (exp_words[k*8+:8] != 0) last_chunk = k;
        checks++;
        if (chunk <= reqs[rk].rsp_chunk)
          fail($sformatf(
               "%s response chunk %0d follows chunk %0d", rname(rk), chunk, reqs[rk].rsp_chunk));
        else if (chunk >= int'(cfg_line_bytes) / 32 || exp_words[chunk*8+:8] == 0)
          fail($sformatf(
               "%s response carries chunk %0d, which holds no named word", rname(rk), chunk));
        else if (wval != exp_words[chunk*8+:8])
          fail($sformatf(
               "%s response chunk %0d carries words %02h, expected %02h",
               rname(
                   rk
               ),
               chunk,
               wval,
               exp_words[chunk*8+:8]
               ));
        if (f[DAT_LAST_LSB] != (chunk == last_chunk))
          fail($sformatf(
               "%s response chunk %0d has last %0d, the final chunk is %0d",
               rname(
                   rk
               ),
               chunk,
               f[DAT_LAST_LSB],
               last_chunk
               ));
        for (int k = 0; k < 8; k++)
        if (wval[k] && f[DAT_BE_LSB+4*k+:4] != 4'hF)
          fail($sformatf(
               "%s response word %0d has byte enables %h",
               rname(
                   rk
               ),
               chunk * 8 + k,
               f[DAT_BE_LSB+4*k+:4]
               ));
        if (f[DAT_KEEPS_LSB])
          fail($sformatf("%s response chunk %0d has keep_shared set", rname(rk), chunk));
        reqs[rk].rsp_chunk = chunk;
      end

      for (int k = 0; k < 8; k++) begin
        int w = chunk * 8 + k;
        if (wval[k]) begin
          bit [31:0] d = f[DAT_DATA_LSB+32*k+:32];
          bit pz = poison[k/2];
          checks++;
          if (!exp_words[w])
            fail($sformatf("%s response carries unrequested word %0d", rname(rk), w));
          else if (reqs[rk].got[w])
            fail($sformatf("%s response carries word %0d twice", rname(rk), w));
          else if (!reqs[rk].done[w])
            fail($sformatf("%s response word %0d sent before it was performed", rname(rk), w));
          else if (reqs[rk].cap_unspec[w]) begin
            // A word whose value was lost must still come back poisoned where
            // its granule is. An unpoisoned one read from the array, or taken
            // over by the requester, then holds the value returned here.
            bit kept_by_owner = reqs[rk].op == REQ_V && reqs[rk].cap_mask[w];
            if (!pz && pois_expected(rk, w, exp_words))
              fail($sformatf(
                   "%s response word %0d of a lost granule returned without poison", rname(rk), w));
            else if (!pz && !kept_by_owner && sh_unknown.exists(
                    wkey(reqs[rk].laddr, w)
                ) && reqs[rk].op != REQ_WTDATA)
              sh_adopt(reqs[rk].laddr, w, d);
            note($sformatf(
                 "%s response word %0d = %08h poison %0d, not specified", rname(rk), w, d, pz));
          end else if (pz && !reqs[rk].fill_err_ok && !pois_expected(rk, w, exp_words))
            fail($sformatf("%s response word %0d poisoned", rname(rk), w));
          else if (!pz && pois_expected(rk, w, exp_words))
            fail($sformatf(
                 "%s response word %0d of a lost granule returned without poison", rname(rk), w));
          else if (!pz && d != reqs[rk].exp_val[w])
            fail($sformatf(
                 "%s response word %0d = %08h, expected %08h", rname(rk), w, d, reqs[rk].exp_val[w]
                 ));
          else if (pz && reqs[rk].cap_exact[w] && d != reqs[rk].exp_val[w])
            fail($sformatf(
                 "%s response word %0d = %08h poisoned, expected %08h poisoned",
                 rname(
                     rk
                 ),
                 w,
                 d,
                 reqs[rk].exp_val[w]
                 ));
          reqs[rk].got[w] = 1'b1;
        end
      end
      if (f[DAT_LAST_LSB]) begin
        if (reqs[rk].got != exp_words)
          fail($sformatf(
               "%s response ended with words %0h, expected %0h", rname(rk), reqs[rk].got, exp_words
               ));
        complete(rk);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Client-side beliefs and owner-local accesses
    // -------------------------------------------------------------------------
    static function automatic void bel_set_own(int c, bit [45:0] la, bit [31:0] mask);
      bit [31:0] s = bel_s.exists(longint'(la)) ? bel_s[longint'(la)] : 0;
      checks++;
      if ((s & ~(32'd1 << c)) != 0)
        fail($sformatf(
             "client %0d owns words of line %0h while clients %0h hold it in S",
             c,
             la,
             s & ~(32'd1 << c)
             ));
      for (int w = 0; w < int'(cfg_words); w++) begin
        if (mask[w]) begin
          longint k = wkey(la, w);
          if (bel_own.exists(k) && bel_own[k] != c)
            fail($sformatf("clients %0d and %0d both own line %0h word %0d", bel_own[k], c, la, w));
          if (own_get(la, w) != c)
            fail($sformatf(
                 "client %0d took line %0h word %0d, the home order gives owner %0d",
                 c,
                 la,
                 w,
                 own_get(
                     la, w
                 )
                 ));
          bel_own[k] = c;
        end
      end
      bel_own_line[longint'(la)] = (bel_own_line.exists(longint'(la)) ? bel_own_line[longint'(la)] :
                                    0) | mask;
    endfunction

    static function automatic void bel_clr_own(int c, bit [45:0] la, bit [31:0] mask);
      for (int w = 0; w < int'(cfg_words); w++) begin
        longint k = wkey(la, w);
        if (mask[w] && bel_own.exists(k) && bel_own[k] == c) bel_own.delete(k);
      end
    endfunction

    static function automatic void bel_set_s(int c, bit [45:0] la);
      checks++;
      for (int w = 0; w < int'(cfg_words); w++) begin
        longint k = wkey(la, w);
        if (bel_own.exists(k) && bel_own[k] != c)
          fail($sformatf(
               "client %0d holds line %0h in S while client %0d owns word %0d", c, la, bel_own[k], w
               ));
      end
      bel_s[longint'(la)] = (bel_s.exists(longint'(la)) ? bel_s[longint'(la)] : 0) | (32'd1 << c);
    endfunction

    static function automatic void bel_clr_s(int c, bit [45:0] la);
      if (bel_s.exists(longint'(la))) begin
        bel_s[longint'(la)] &= ~(32'd1 << c);
        if (bel_s[longint'(la)] == 0) bel_s.delete(longint'(la));
      end
    endfunction

    // a write at the owner, recorded when it happens
    static function automatic void owner_write(int c, bit [45:0] la, int w, bit [31:0] v);
      checks++;
      n_local++;
      if (own_get(la, w) != c)
        fail($sformatf(
             "client %0d wrote line %0h word %0d locally, the home order gives owner %0d",
             c,
             la,
             w,
             own_get(
                 la, w
             )
             ));
      sh_put(la, w, v);
      sh_unknown.delete(wkey(la, w));
    endfunction

    // a read of a local owned or S copy
    static function automatic void local_read(int c, bit [45:0] la, int w, bit [31:0] v,
                                              string what);
      checks++;
      n_local++;
      if (sh_unknown.exists(wkey(la, w))) sh_adopt(la, w, v);
      else if (v != sh_get(la, w))
        fail($sformatf(
             "client %0d read %s line %0h word %0d = %08h, expected %08h",
             c,
             what,
             la,
             w,
             v,
             sh_get(
                 la, w
             )
             ));
    endfunction

    // -------------------------------------------------------------------------
    // Watchdog and end of test
    // -------------------------------------------------------------------------
    static function automatic void watchdog();
      foreach (reqs[rk]) begin
        longint bound = longint'(reqs[rk].older + 1) * longint'(cfg_bound);
        if (reqs[rk].t_acc >= 0 && longint'(cycle) - reqs[rk].t_acc > bound) begin
          fail($sformatf(
               "%s not completed %0d cycles after acceptance (bound %0d)%s%s",
               rname(
                   rk
               ),
               longint'(cycle) - reqs[rk].t_acc,
               bound,
               reqs[rk].committed ? "" : ", never committed",
               reqs[rk].committed && reqs[rk].own_wait != 0 ? ", waiting on owners" : ""
               ));
          reqs[rk].t_acc = longint'(cycle);
        end
      end
    endfunction

    static function automatic void reset_model();
      reqs.delete();
      evict_last.delete();
      victim_snap.delete();
      victim_lines.delete();
      victim_known.delete();
      trk_req.delete();
      pull_req.delete();
      fexp.delete();
      for (int c = 0; c < 32; c++) fout[c] = {};
      for (int s = 0; s < 16; s++) maint[s].active = 0;
    endfunction

  endclass

  // package entry points
  function automatic void fail(string msg);
    ref_model::fail(msg);
  endfunction

  function automatic bit [31:0] sh_get(bit [45:0] laddr, int w);
    return ref_model::sh_get(laddr, w);
  endfunction

  function automatic void sh_put(bit [45:0] laddr, int w, bit [31:0] v);
    ref_model::sh_put(laddr, w, v);
  endfunction

  function automatic int own_get(bit [45:0] laddr, int w);
    return ref_model::own_get(laddr, w);
  endfunction

  function automatic void own_put(bit [45:0] laddr, int w, int c);
    ref_model::own_put(laddr, w, c);
  endfunction

  function automatic bit [31:0] shr_get(bit [45:0] laddr);
    return ref_model::shr_get(laddr);
  endfunction

  function automatic void shr_put(bit [45:0] laddr, bit [31:0] v);
    ref_model::shr_put(laddr, v);
  endfunction

  function automatic bit [63:0] amo_apply(bit [2:0] op, bit size, bit [63:0] old, bit [63:0] opd,
                                          bit [63:0] cmp);
    return ref_model::amo_apply(op, size, old, opd, cmp);
  endfunction

  function automatic bit [255:0] mem_beat(longint b);
    return ref_model::mem_beat(b);
  endfunction

  function automatic bit [31:0] mem_peek_word(bit [45:0] la, int w);
    return ref_model::mem_peek_word(la, w);
  endfunction

  function automatic void push_cmd(int client, cmd_t c);
    ref_model::push_cmd(client, c);
  endfunction

  function automatic bit client_idle(int client);
    return ref_model::client_idle(client);
  endfunction

  function automatic void hist_note(bit [45:0] la, int w, bit [31:0] v, longint t);
    ref_model::hist_note(la, w, v, t);
  endfunction

  function automatic bit hist_ok(bit [45:0] la, int w, bit [31:0] v, longint t0);
    return ref_model::hist_ok(la, w, v, t0);
  endfunction

  function automatic void vote_void_written(bit [45:0] la);
    ref_model::vote_void_written(la);
  endfunction

  function automatic string rname(int rk);
    return ref_model::rname(rk);
  endfunction

  function automatic bit [3:0] ingress_err(flit_t f, int slice);
    return ref_model::ingress_err(f, slice);
  endfunction

  function automatic void obs_req(int client, flit_t f, int slice);
    ref_model::obs_req(client, f, slice);
  endfunction

  function automatic void obs_req_accept(int client, flit_t f);
    ref_model::obs_req_accept(client, f);
  endfunction

  function automatic void add_fexp(int rk, int dst, bit [2:0] op, bit [45:0] la, bit [31:0] mask);
    ref_model::add_fexp(rk, dst, op, la, mask);
  endfunction

  function automatic void commit(int slice, int trk, int src, int txn, bit [2:0] op, bit [45:0] la,
                                 bit [31:0] wmask);
    ref_model::commit(slice, trk, src, txn, op, la, wmask);
  endfunction

  function automatic int only_owner(bit [31:0] m[int]);
    return ref_model::only_owner(m);
  endfunction

  function automatic void save_undo(int rk, int w);
    ref_model::save_undo(rk, w);
  endfunction

  function automatic void try_perform(int rk);
    ref_model::try_perform(rk);
  endfunction

  function automatic void obs_pull(int slice, flit_t f);
    ref_model::obs_pull(slice, f);
  endfunction

  function automatic void obs_payload(int client, int slice, flit_t f);
    ref_model::obs_payload(client, slice, f);
  endfunction

  function automatic void obs_fwd(int slice, flit_t f);
    ref_model::obs_fwd(slice, f);
  endfunction

  function automatic void victim_fill(int slice, bit [45:0] la);
    ref_model::victim_fill(slice, la);
  endfunction

  function automatic int find_fout(int client, int slice, int trk, bit inv);
    return ref_model::find_fout(client, slice, trk, inv);
  endfunction

  function automatic void answer_word(int client, fout_t o, int w, bit has_v, bit [31:0] v,
                                      bit keeps, bit pz);
    ref_model::answer_word(client, o, w, has_v, v, keeps, pz);
  endfunction

  function automatic void obs_cli_rsp(int client, int slice, flit_t f);
    ref_model::obs_cli_rsp(client, slice, f);
  endfunction

  function automatic void obs_cli_dat(int client, int slice, flit_t f);
    ref_model::obs_cli_dat(client, slice, f);
  endfunction

  function automatic void complete(int rk);
    ref_model::complete(rk);
  endfunction

  function automatic void undo(int rk);
    ref_model::undo(rk);
  endfunction

  function automatic void obs_home_rsp(int slice, flit_t f);
    ref_model::obs_home_rsp(slice, f);
  endfunction

  function automatic void obs_home_dat(int slice, flit_t f);
    ref_model::obs_home_dat(slice, f);
  endfunction

  function automatic void bel_set_own(int c, bit [45:0] la, bit [31:0] mask);
    ref_model::bel_set_own(c, la, mask);
  endfunction

  function automatic void bel_clr_own(int c, bit [45:0] la, bit [31:0] mask);
    ref_model::bel_clr_own(c, la, mask);
  endfunction

  function automatic void bel_set_s(int c, bit [45:0] la);
    ref_model::bel_set_s(c, la);
  endfunction

  function automatic void bel_clr_s(int c, bit [45:0] la);
    ref_model::bel_clr_s(c, la);
  endfunction

  function automatic void owner_write(int c, bit [45:0] la, int w, bit [31:0] v);
    ref_model::owner_write(c, la, w, v);
  endfunction

  function automatic void local_read(int c, bit [45:0] la, int w, bit [31:0] v, string what);
    ref_model::local_read(c, la, w, v, what);
  endfunction

  function automatic void watchdog();
    ref_model::watchdog();
  endfunction

  function automatic void reset_model();
    ref_model::reset_model();
  endfunction

  `include "shn_tb_acc_model.svh"

endpackage
