// ============================================================================
// tb_data.sv : data array and merge unit testbench
// ============================================================================


module tb_data #(
    parameter int NUM_SETS    = 16,
    parameter int NUM_WAYS    = 4,
    parameter int LINE_BYTES  = 64,
    parameter int NUM_CLIENTS = 32
);

  // ---------------------------------------------------------------------------
  // Sizes and constants
  // ---------------------------------------------------------------------------
  localparam int WORDS = LINE_BYTES / 4;
  localparam int CHUNKS = LINE_BYTES / 32;
  localparam int GRANS = LINE_BYTES / 8;
  localparam int LINES = NUM_SETS * NUM_WAYS;
  localparam int SET_W = $clog2(NUM_SETS);
  localparam int WAY_W = $clog2(NUM_WAYS);
  localparam int CLIENT_W = $clog2(NUM_CLIENTS);
  localparam int GRAN_IDX_W = $clog2(GRANS);
  localparam int TAG_W = 12;

  localparam bit [1:0] OP_READ = 2'd0;
  localparam bit [1:0] OP_WRITE = 2'd1;
  localparam bit [1:0] OP_AMO = 2'd2;

  localparam bit [2:0] A_SWAP = 3'd0;
  localparam bit [2:0] A_CAS = 3'd1;
  localparam bit [2:0] A_ADD = 3'd2;
  localparam bit [2:0] A_SMIN = 3'd3;
  localparam bit [2:0] A_SMAX = 3'd4;
  localparam bit [2:0] A_UMIN = 3'd5;
  localparam bit [2:0] A_UMAX = 3'd6;

  localparam bit [7:0] POISON_SYN = 8'h7F;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit under test
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  // rst_n falls at time 0, so every asynchronous reset sees an edge
  logic rst_n = 1'b1;
  initial rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                    dp_cmd_valid;
  logic [             1:0] dp_cmd_op;
  logic [       SET_W-1:0] dp_cmd_set;
  logic [       WAY_W-1:0] dp_cmd_way;
  logic [       WORDS-1:0] dp_cmd_wmask;
  logic [  LINE_BYTES-1:0] dp_cmd_be;
  logic [LINE_BYTES*8-1:0] dp_cmd_wdata;
  logic [       WORDS-1:0] dp_cmd_own_mask;
  logic [    CLIENT_W-1:0] dp_cmd_owner;
  logic                    dp_cmd_own_check;
  logic [             2:0] dp_cmd_amo_op;
  logic                    dp_cmd_amo_size;
  logic [       GRANS-1:0] dp_cmd_wpoison;
  logic [       TAG_W-1:0] dp_cmd_tag;
  logic                    dp_room;
  logic                    dp_res_valid;
  logic [       TAG_W-1:0] dp_res_tag;
  logic [LINE_BYTES*8-1:0] dp_res_data;
  logic [       GRANS-1:0] dp_res_poison;
  logic [     WORDS*5-1:0] dp_res_vote;
  logic [       WORDS-1:0] dp_res_own_match;
  logic                    dp_res_ce;
  logic                    dp_res_ue;
  logic [  GRAN_IDX_W-1:0] dp_res_err_granule;
  logic [             7:0] dp_res_syndrome;

  shn_llc_data #(
      .NUM_SETS   (NUM_SETS),
      .NUM_WAYS   (NUM_WAYS),
      .LINE_BYTES (LINE_BYTES),
      .NUM_CLIENTS(NUM_CLIENTS),
      .DP_TAG_W   (TAG_W)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .dp_cmd_valid      (dp_cmd_valid),
      .dp_cmd_op         (dp_cmd_op),
      .dp_cmd_set        (dp_cmd_set),
      .dp_cmd_way        (dp_cmd_way),
      .dp_cmd_wmask      (dp_cmd_wmask),
      .dp_cmd_be         (dp_cmd_be),
      .dp_cmd_wdata      (dp_cmd_wdata),
      .dp_cmd_own_mask   (dp_cmd_own_mask),
      .dp_cmd_owner      (dp_cmd_owner),
      .dp_cmd_own_check  (dp_cmd_own_check),
      .dp_cmd_amo_op     (dp_cmd_amo_op),
      .dp_cmd_amo_size   (dp_cmd_amo_size),
      .dp_cmd_wpoison    (dp_cmd_wpoison),
      .dp_cmd_tag        (dp_cmd_tag),
      .dp_room           (dp_room),
      .dp_res_valid      (dp_res_valid),
      .dp_res_tag        (dp_res_tag),
      .dp_res_data       (dp_res_data),
      .dp_res_poison     (dp_res_poison),
      .dp_res_vote       (dp_res_vote),
      .dp_res_own_match  (dp_res_own_match),
      .dp_res_ce         (dp_res_ce),
      .dp_res_ue         (dp_res_ue),
      .dp_res_err_granule(dp_res_err_granule),
      .dp_res_syndrome   (dp_res_syndrome)
  );

  // ---------------------------------------------------------------------------
  // Reference SECDED code
  // ---------------------------------------------------------------------------
  // Column table rebuilt from the documented rule: weight-3 bytes in
  // ascending order, then 8'h1F rotated left by 0 to 7, then one check bit each.
  bit [7:0] column[72];

  function automatic void build_columns();
    int k = 0;
    for (int v = 0; v < 256; v++) begin
      if ($countones(v) == 3) begin
        column[k] = 8'(v);
        k++;
      end
    end
    for (int r = 0; r < 8; r++) column[56+r] = 8'((16'h1F << r) | (16'h1F >> (8 - r)));
    for (int j = 0; j < 8; j++) column[64+j] = 8'(1 << j);
  endfunction

  function automatic bit [7:0] ref_check(bit [63:0] d);
    bit [7:0] c = 0;
    for (int i = 0; i < 64; i++) if (d[i]) c ^= column[i];
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference array
  // ---------------------------------------------------------------------------
  // Each granule keeps its stored data bits and the syndrome the stored word
  // will produce (injected flips and the poison mask folded in).
  bit [63:0] ref_raw  [LINES] [GRANS];
  bit [ 7:0] ref_syn  [LINES] [GRANS];
  bit        ref_known[LINES];

  typedef struct {
    bit [63:0] value;
    bit        bad;
    bit        ce;
    bit        ue;
    bit [7:0]  syn;
  } gran_t;

  function automatic gran_t ref_decode(int line, int g);
    gran_t r;
    bit [7:0] s = ref_syn[line][g];
    r.value = ref_raw[line][g];
    r.syn = s;
    r.bad = 0;
    r.ce = 0;
    r.ue = 0;
    if (s == 0) return r;
    for (int i = 0; i < 72; i++) begin
      if (column[i] == s) begin
        r.ce = 1;
        if (i < 64) r.value[i] = ~r.value[i];
        return r;
      end
    end
    r.bad = 1;
    r.ue  = 1;
    return r;
  endfunction

  function automatic bit [4:0] ref_vote(bit [31:0] w);
    bit [4:0] v;
    for (int b = 0; b < 5; b++) begin
      int n = 0;
      for (int k = 0; k < 5; k++) n += w[5*k+b];
      v[b] = (n >= 3);
    end
    return v;
  endfunction

  function automatic bit [31:0] ref_ownid(bit [4:0] owner);
    return {7'd0, owner, owner, owner, owner, owner};
  endfunction

  function automatic bit [63:0] ref_amo(bit [2:0] op, bit wide, bit [63:0] old, bit [63:0] opnd,
                                        bit [63:0] cmp);
    longint so, sp;
    longint unsigned uo, up;
    bit eq;
    if (wide) begin
      so = longint'(old);
      sp = longint'(opnd);
      uo = old;
      up = opnd;
      eq = (old == cmp);
    end else begin
      so = longint'(int'(old[31:0]));
      sp = longint'(int'(opnd[31:0]));
      uo = {32'd0, old[31:0]};
      up = {32'd0, opnd[31:0]};
      eq = (old[31:0] == cmp[31:0]);
    end
    case (op)
      A_SWAP:  return opnd;
      A_CAS:   return eq ? opnd : old;
      A_ADD:   return old + opnd;
      A_SMIN:  return (so < sp) ? old : opnd;
      A_SMAX:  return (so > sp) ? old : opnd;
      A_UMIN:  return (uo < up) ? old : opnd;
      A_UMAX:  return (uo > up) ? old : opnd;
      default: return old;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Commands and expected results
  // ---------------------------------------------------------------------------
  typedef struct {
    bit [1:0]       op;
    int             set;
    int             way;
    bit [31:0]      wmask;
    bit [127:0]     be;
    bit [1023:0]    wdata;
    bit [31:0]      own_mask;
    bit [4:0]       owner;
    bit             own_check;
    bit [2:0]       amo_op;
    bit             amo_size;
    bit [15:0]      wpoison;
    bit [TAG_W-1:0] tag;
  } cmd_t;

  typedef struct {
    bit [TAG_W-1:0] tag;
    bit             known;
    bit [1023:0]    data;
    bit [31:0]      dmask;
    bit [15:0]      poison;
    bit [159:0]     owner;
    bit [31:0]      own_match;
    bit             ce;
    bit             ue;
    bit [3:0]       err_granule;
    bit [7:0]       syndrome;
    longint         drive_cycle;
    bit [1:0]       op;
  } exp_t;

  exp_t               expect_q     [$];
  int                 errors = 0;
  int                 results = 0;
  longint             cycle = 0;
  bit     [TAG_W-1:0] next_tag = 0;

  function automatic int line_of(int set, int way);
    return set * NUM_WAYS + way;
  endfunction

  // Apply one command to the reference array in command order and return
  // what the unit must answer.
  function automatic exp_t ref_apply(cmd_t c);
    exp_t e;
    int line = line_of(c.set, c.way);
    gran_t gd[GRANS];
    bit [31:0] old_word[WORDS];
    bit [31:0] new_word[WORDS];
    bit [GRANS-1:0] counted;
    bit [CHUNKS-1:0] chunk_hit;
    bit [31:0] written;
    bit [31:0] whole;
    bit [31:0] whole_pre;
    bit [31:0] named;
    int amo_index;
    bit [63:0] amo_old, amo_opnd, amo_cmp, amo_new;
    e = '{default: 0};
    e.tag = c.tag;
    e.op = c.op;
    e.known = ref_known[line];

    for (int g = 0; g < GRANS; g++) begin
      gd[g] = ref_decode(line, g);
      old_word[2*g] = gd[g].value[31:0];
      old_word[2*g+1] = gd[g].value[63:32];
    end

    named = c.wmask & ((1 << WORDS) - 1);
    if (c.op == OP_WRITE) named |= c.own_mask;
    named &= (WORDS == 32) ? 32'hFFFF_FFFF : ((32'd1 << WORDS) - 1);

    for (int ch = 0; ch < CHUNKS; ch++) begin
      bit [7:0] wm = 8'(c.wmask >> (8 * ch));
      bit [7:0] om = 8'(c.own_mask >> (8 * ch));
      bit [3:0] wp = 4'(c.wpoison >> (4 * ch));
      case (c.op)
        OP_READ, OP_AMO: chunk_hit[ch] = (wm != 0);
        OP_WRITE: chunk_hit[ch] = (wm != 0) || (om != 0) || (wp != 0);
        default: chunk_hit[ch] = 0;
      endcase
    end

    // words a write replaces whole, whose old errors are not reported
    whole_pre = 0;
    if (c.op == OP_WRITE) begin
      for (int w = 0; w < WORDS; w++) begin
        whole_pre[w] = c.own_mask[w] ||
            (c.wmask[w] && (&c.be[4*w+:4]) && (!c.own_check || ref_vote(old_word[w]) == c.owner));
      end
    end

    for (int g = 0; g < GRANS; g++) begin
      bit gran_named = named[2*g] | named[2*g+1];
      if (c.op == OP_READ) counted[g] = gran_named;
      else counted[g] = chunk_hit[g/4] && !(whole_pre[2*g] && whole_pre[2*g+1]);
      e.poison[g] = gd[g].bad & gran_named;
    end

    for (int w = 0; w < WORDS; w++) begin
      e.data[32*w+:32] = old_word[w];
      e.owner[5*w+:5]  = ref_vote(old_word[w]);
    end
    e.dmask = named;

    begin
      int first_ue = -1;
      int first_ce = -1;
      for (int g = GRANS - 1; g >= 0; g--) begin
        if (counted[g] && gd[g].ue) first_ue = g;
        if (counted[g] && gd[g].ce) first_ce = g;
      end
      e.ce = (first_ce >= 0);
      e.ue = (first_ue >= 0);
      if (first_ue >= 0) begin
        e.err_granule = 4'(first_ue);
        e.syndrome = gd[first_ue].syn;
      end else if (first_ce >= 0) begin
        e.err_granule = 4'(first_ce);
        e.syndrome = gd[first_ce].syn;
      end
    end

    // new contents
    written = 0;
    whole   = 0;
    for (int w = 0; w < WORDS; w++) new_word[w] = old_word[w];
    if (c.op == OP_WRITE) begin
      for (int w = 0; w < WORDS; w++) begin
        if (c.own_mask[w]) begin
          new_word[w] = ref_ownid(c.owner);
          whole[w] = 1;
        end else if (c.wmask[w] && (!c.own_check || ref_vote(old_word[w]) == c.owner)) begin
          written[w] = 1;
          for (int b = 0; b < 4; b++) if (c.be[4*w+b]) new_word[w][8*b+:8] = c.wdata[32*w+8*b+:8];
          whole[w] = (c.be[4*w+:4] == 4'hF);
        end
      end
    end else if (c.op == OP_AMO) begin
      amo_index = 0;
      for (int w = WORDS - 1; w >= 0; w--) if (c.wmask[w]) amo_index = w;
      amo_old = {old_word[amo_index|1], old_word[amo_index]};
      amo_opnd = {c.wdata[32*(amo_index|1)+:32], c.wdata[32*amo_index+:32]};
      amo_cmp = {c.wdata[32*((amo_index^4)|1)+:32], c.wdata[32*(amo_index^4)+:32]};
      amo_new = ref_amo(c.amo_op, c.amo_size, amo_old, amo_opnd, amo_cmp);
      new_word[amo_index] = amo_new[31:0];
      if (c.amo_size) new_word[amo_index|1] = amo_new[63:32];
    end
    e.own_match = written;

    if (c.op != OP_READ) begin
      for (int g = 0; g < GRANS; g++) begin
        if (chunk_hit[g/4]) begin
          // a write's poison lands only in a granule where it changes a word
          bit changed = written[2*g] || written[2*g+1] || c.own_mask[2*g] || c.own_mask[2*g+1];
          bit p = (c.wpoison[g] && (c.op == OP_AMO || changed)) ||
              (gd[g].bad && !(whole[2*g] && whole[2*g+1]));
          ref_raw[line][g] = {new_word[2*g+1], new_word[2*g]};
          ref_syn[line][g] = p ? POISON_SYN : 8'd0;
        end
      end
    end
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // Backdoor to the bank RAMs
  // ---------------------------------------------------------------------------
  // Bank map: r = set[1:0] ^ way[1:0]. A 64-byte line keeps chunk c in bank
  // {r[0], c ^ r[1]} at row set*WAYS/2 + way/2, a 128-byte line in bank c ^ r
  // at row set*WAYS + way.
  function automatic void locate(int set, int way, int chunk, output int bank, output int row);
    int r = (set ^ way) & 3;
    if (LINE_BYTES == 128) begin
      bank = chunk ^ r;
      row  = set * NUM_WAYS + way;
    end else begin
      bank = (r & 1) * 2 + (chunk ^ (r >> 1));
      row  = set * (NUM_WAYS / 2) + way / 2;
    end
  endfunction

  function automatic bit [287:0] ram_get(int bank, int row);
    case (bank)
      0: return dut.g_bank[0].u_bank.u_ram.mem[row];
      1: return dut.g_bank[1].u_bank.u_ram.mem[row];
      2: return dut.g_bank[2].u_bank.u_ram.mem[row];
      default: return dut.g_bank[3].u_bank.u_ram.mem[row];
    endcase
  endfunction

  task automatic ram_put(int bank, int row, bit [287:0] v);
    case (bank)
      0: dut.g_bank[0].u_bank.u_ram.mem[row] = v;
      1: dut.g_bank[1].u_bank.u_ram.mem[row] = v;
      2: dut.g_bank[2].u_bank.u_ram.mem[row] = v;
      default: dut.g_bank[3].u_bank.u_ram.mem[row] = v;
    endcase
  endtask

  // Flip stored bits of a granule: positions 0..63 are data, 64..71 check.
  task automatic inject(int set, int way, int g, int pos);
    int bank, row, line;
    bit [287:0] v;
    line = line_of(set, way);
    locate(set, way, g / 4, bank, row);
    v = ram_get(bank, row);
    if (pos < 64) begin
      v[64*(g%4)+pos] ^= 1'b1;
      ref_raw[line][g][pos] ^= 1'b1;
    end else begin
      v[256+8*(g%4)+pos-64] ^= 1'b1;
    end
    ref_syn[line][g] ^= column[pos];
    ram_put(bank, row, v);
  endtask

  // Change stored data bits and their check bits together, so the granule
  // still decodes as before.
  task automatic rewrite_clean(int set, int way, int g, bit [63:0] flip);
    int bank, row, line;
    bit [287:0] v;
    line = line_of(set, way);
    locate(set, way, g / 4, bank, row);
    v = ram_get(bank, row);
    v[64*(g%4)+:64] ^= flip;
    v[256+8*(g%4)+:8] ^= ref_check(flip);
    ref_raw[line][g] ^= flip;
    ram_put(bank, row, v);
  endtask

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  // A command is released while dp_room is high and reaches the unit
  // drive_lag cycles later (1 to 3), as from a core whose issue stage sits
  // that far ahead of the data command.
  cmd_t   send_q          [$];
  cmd_t   line_q          [$];
  longint due_q           [$];
  int     drive_lag = 1;
  int     gap_max = 0;
  int     gap_left = 0;
  bit     drive_first = 0;

  task automatic drive_idle();
    dp_cmd_valid     <= 1'b0;
    dp_cmd_op        <= 'x;
    dp_cmd_set       <= 'x;
    dp_cmd_way       <= 'x;
    dp_cmd_wmask     <= 'x;
    dp_cmd_be        <= 'x;
    dp_cmd_wdata     <= 'x;
    dp_cmd_own_mask  <= 'x;
    dp_cmd_owner     <= 'x;
    dp_cmd_own_check <= 'x;
    dp_cmd_amo_op    <= 'x;
    dp_cmd_amo_size  <= 'x;
    dp_cmd_wpoison   <= 'x;
    dp_cmd_tag       <= 'x;
  endtask

  initial drive_idle();

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      drive_idle();
    end else begin
      if (drive_first && send_q.size() != 0) begin
        // first cycle out of reset: dp_room rises in this very cycle
        line_q.push_back(send_q.pop_front());
        due_q.push_back(cycle);
        drive_first = 0;
      end else if (send_q.size() != 0 && dp_room && gap_left == 0) begin
        line_q.push_back(send_q.pop_front());
        due_q.push_back(cycle + drive_lag - 1);
        gap_left = (gap_max == 0) ? 0 : $urandom_range(gap_max, 0);
      end else if (gap_left != 0) begin
        gap_left--;
      end
      if (line_q.size() != 0 && due_q[0] <= cycle) begin
        cmd_t c;
        exp_t e;
        c = line_q.pop_front();
        void'(due_q.pop_front());
        e = ref_apply(c);
        e.drive_cycle = cycle;
        expect_q.push_back(e);
        dp_cmd_valid     <= 1'b1;
        dp_cmd_op        <= c.op;
        dp_cmd_set       <= SET_W'(c.set);
        dp_cmd_way       <= WAY_W'(c.way);
        dp_cmd_wmask     <= WORDS'(c.wmask);
        dp_cmd_be        <= LINE_BYTES'(c.be);
        dp_cmd_wdata     <= (LINE_BYTES * 8)'(c.wdata);
        dp_cmd_own_mask  <= WORDS'(c.own_mask);
        dp_cmd_owner     <= CLIENT_W'(c.owner);
        dp_cmd_own_check <= c.own_check;
        dp_cmd_amo_op    <= c.amo_op;
        dp_cmd_amo_size  <= c.amo_size;
        dp_cmd_wpoison   <= GRANS'(c.wpoison);
        dp_cmd_tag       <= c.tag;
      end else begin
        drive_idle();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  longint lat_min = 1000;
  longint lat_max = 0;
  longint last_result_cycle = 0;
  longint votes_beyond = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  always @(posedge clk) begin
    if (rst_n && dp_res_valid) begin
      results++;
      last_result_cycle = cycle - 1;
      if (expect_q.size() == 0) begin
        fail($sformatf("result tag %0h with nothing expected", dp_res_tag));
      end else begin
        exp_t   e;
        longint lat;
        e   = expect_q.pop_front();
        lat = cycle - 1 - e.drive_cycle;
        if (lat < lat_min) lat_min = lat;
        if (lat > lat_max) lat_max = lat;
        if (dp_res_tag !== e.tag) fail($sformatf("tag %0h, expected %0h", dp_res_tag, e.tag));
        if (e.op == OP_WRITE && dp_res_own_match !== WORDS'(e.own_match))
          fail($sformatf(
               "tag %0h own_match %h, expected %h", e.tag, dp_res_own_match, WORDS'(e.own_match)));
        if (e.op != OP_WRITE && dp_res_own_match !== '0)
          fail($sformatf("tag %0h own_match %h on a non-write", e.tag, dp_res_own_match));
        if (e.known) begin
          for (int w = 0; w < WORDS; w++) begin
            if (e.dmask[w]) begin
              if (dp_res_data[32*w+:32] !== e.data[32*w+:32])
                fail($sformatf(
                     "tag %0h word %0d data %h, expected %h",
                     e.tag,
                     w,
                     dp_res_data[32*w+:32],
                     e.data[32*w+:32]
                     ));
              if (e.owner[5*w+:5] >= NUM_CLIENTS) votes_beyond++;
              if (dp_res_vote[5*w+:5] !== e.owner[5*w+:5])
                fail($sformatf(
                     "tag %0h word %0d voted ID %0d, expected %0d",
                     e.tag,
                     w,
                     dp_res_vote[5*w+:5],
                     e.owner[5*w+:5]
                     ));
            end
          end
          if (dp_res_poison !== GRANS'(e.poison))
            fail($sformatf("tag %0h poison %h, expected %h", e.tag, dp_res_poison, GRANS'(e.poison)
                 ));
          if (dp_res_ce !== e.ce || dp_res_ue !== e.ue)
            fail($sformatf(
                 "tag %0h ce/ue %b%b, expected %b%b", e.tag, dp_res_ce, dp_res_ue, e.ce, e.ue));
          else if ((e.ce || e.ue) && (dp_res_err_granule !== GRAN_IDX_W'(e.err_granule) ||
                                      dp_res_syndrome !== e.syndrome))
            fail($sformatf(
                 "tag %0h error granule %0d syndrome %h, expected %0d %h",
                 e.tag,
                 dp_res_err_granule,
                 dp_res_syndrome,
                 e.err_granule,
                 e.syndrome
                 ));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Command helpers
  // ---------------------------------------------------------------------------
  function automatic bit [31:0] all_words();
    return (WORDS == 32) ? 32'hFFFF_FFFF : ((32'd1 << WORDS) - 1);
  endfunction

  function automatic bit [1023:0] random_line();
    bit [1023:0] v;
    for (int i = 0; i < 32; i++) v[32*i+:32] = $urandom;
    return v;
  endfunction

  function automatic cmd_t blank(int set, int way);
    cmd_t c = '{default: 0};
    c.set = set;
    c.way = way;
    return c;
  endfunction

  task automatic send(cmd_t c);
    c.tag = next_tag;
    next_tag++;
    send_q.push_back(c);
  endtask

  task automatic read_line(int set, int way, bit [31:0] mask);
    cmd_t c = blank(set, way);
    c.op = OP_READ;
    c.wmask = mask;
    send(c);
  endtask

  task automatic write_words(int set, int way, bit [31:0] mask, bit [127:0] be, bit [1023:0] data);
    cmd_t c = blank(set, way);
    c.op = OP_WRITE;
    c.wmask = mask;
    c.be = be;
    c.wdata = data;
    send(c);
  endtask

  task automatic amo(int set, int way, int word, bit [2:0] op, bit wide, bit [63:0] operand,
                     bit [63:0] compare);
    cmd_t c = blank(set, way);
    c.op = OP_AMO;
    c.amo_op = op;
    c.amo_size = wide;
    c.wmask = wide ? (32'd3 << word) : (32'd1 << word);
    c.wdata = random_line();
    c.wdata[32*word+:32] = operand[31:0];
    if (wide) c.wdata[32*(word+1)+:32] = operand[63:32];
    c.wdata[32*(word^4)+:32] = compare[31:0];
    if (wide) c.wdata[32*((word^4)+1)+:32] = compare[63:32];
    c.be = {4{$urandom}};
    // a poisoned operand poisons the granule of the named word
    if ($urandom_range(7) == 0) c.wpoison = 16'd1 << (word / 2);
    send(c);
  endtask

  task automatic drain();
    int guard = 0;
    while ((send_q.size() != 0 || line_q.size() != 0 || expect_q.size() != 0) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 100000)
      fail($sformatf(
           "drain timed out: send %0d line %0d expect %0d room %b",
           send_q.size(),
           line_q.size(),
           expect_q.size(),
           dp_room
           ));
    repeat (2) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic init_lines();
    for (int s = 0; s < NUM_SETS; s++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        ref_known[line_of(s, w)] = 0;
        write_words(s, w, all_words(), '1, random_line());
      end
    end
    drain();
    for (int l = 0; l < LINES; l++) ref_known[l] = 1;
  endtask

  task automatic test_read_all();
    for (int s = 0; s < NUM_SETS; s++)
      for (int w = 0; w < NUM_WAYS; w++) read_line(s, w, all_words());
    drain();
  endtask

  task automatic test_latency(output longint unloaded);
    unloaded = 0;
    for (int i = 0; i < 8; i++) begin
      drain();
      lat_max = 0;
      read_line($urandom_range(NUM_SETS - 1), $urandom_range(NUM_WAYS - 1), 32'd1 << $urandom_range(
                WORDS - 1));
      drain();
      if (lat_max > unloaded) unloaded = lat_max;
      lat_max = 0;
      amo($urandom_range(NUM_SETS - 1), $urandom_range(NUM_WAYS - 1), 2 * $urandom_range(
          WORDS / 2 - 1), A_ADD, 1, 64'd1, 64'd0);
      drain();
      if (lat_max > unloaded) unloaded = lat_max;
    end
    if (unloaded > 5) fail($sformatf("unloaded latency %0d above 5", unloaded));
  endtask

  task automatic test_byte_merge();
    for (int i = 0; i < 400; i++) begin
      int s = $urandom_range(NUM_SETS - 1);
      int w = $urandom_range(NUM_WAYS - 1);
      bit [31:0] mask = $urandom & all_words();
      bit [127:0] be = {$urandom, $urandom, $urandom, $urandom};
      if (i % 3 == 0) mask = 32'd1 << $urandom_range(WORDS - 1);
      write_words(s, w, mask, be, random_line());
      if (i % 2 == 0) read_line(s, w, all_words());
    end
    drain();
  endtask

  task automatic test_owner();
    for (int i = 0; i < 300; i++) begin
      int   s = $urandom_range(NUM_SETS - 1);
      int   w = $urandom_range(NUM_WAYS - 1);
      cmd_t c = blank(s, w);
      c.op = OP_WRITE;
      c.owner = 5'($urandom_range(NUM_CLIENTS - 1));
      case (i % 3)
        0: begin
          c.own_mask = $urandom & all_words();
          c.wmask = $urandom & all_words();
          c.be = '1;
          c.wdata = random_line();
        end
        1: begin
          c.own_check = 1;
          c.wmask = $urandom & all_words();
          c.be = {$urandom, $urandom, $urandom, $urandom};
          c.wdata = random_line();
        end
        default: begin
          c.own_check = 1;
          c.own_mask = $urandom & $urandom & all_words();
          c.wmask = $urandom & all_words();
          c.be = '1;
          c.wdata = random_line();
        end
      endcase
      send(c);
      if (i % 2 == 1) read_line(s, w, all_words());
    end
    drain();

    // every owner ID, then a write-back that names the right owner
    for (int o = 0; o < NUM_CLIENTS; o++) begin
      cmd_t c = blank(o % NUM_SETS, (o / NUM_SETS) % NUM_WAYS);
      c.op = OP_WRITE;
      c.owner = 5'(o);
      c.own_mask = 32'h0000_0005 << (2 * (o % (WORDS / 4)));
      send(c);
      read_line(c.set, c.way, c.own_mask);
      c.own_mask = 0;
      c.own_check = 1;
      c.wmask = all_words();
      c.be = '1;
      c.wdata = random_line();
      send(c);
      read_line(c.set, c.way, all_words());
    end
    drain();
  endtask

  task automatic test_vote();
    for (int i = 0; i < 120; i++) begin
      int s = $urandom_range(NUM_SETS - 1);
      int w = $urandom_range(NUM_WAYS - 1);
      int word = $urandom_range(WORDS - 1);
      int g = word / 2;
      int bad_copies = 1 + (i % 2);
      int first = $urandom_range(4);
      int second = (first + 1 + $urandom_range(3)) % 5;
      bit [4:0] owner = 5'($urandom_range(NUM_CLIENTS - 1));
      bit [4:0] other = 5'((owner + 1 + $urandom_range(NUM_CLIENTS - 2)) % NUM_CLIENTS);
      bit [63:0] flip = 0;
      cmd_t c = blank(s, w);
      c.op = OP_WRITE;
      c.owner = owner;
      c.own_mask = 32'd1 << word;
      send(c);
      drain();
      if (i % 4 < 2) begin
        // whole copies replaced, check bits kept consistent
        bit [31:0] f = 0;
        f[5*first+:5] = 5'($urandom) | 5'd1;
        if (bad_copies == 2) f[5*second+:5] = 5'($urandom) | 5'd1;
        flip = (word % 2) ? {f, 32'd0} : {32'd0, f};
        rewrite_clean(s, w, g, flip);
      end else begin
        // a real double-bit error, one bit in each of two copies
        int b0 = $urandom_range(4);
        int b1 = $urandom_range(4);
        int base = (word % 2) * 32;
        inject(s, w, g, base + 5 * first + b0);
        if (bad_copies == 2) inject(s, w, g, base + 5 * second + b1);
      end
      read_line(s, w, 32'd1 << word);
      // own_check with the right owner writes, with another owner does not
      c = blank(s, w);
      c.op = OP_WRITE;
      c.own_check = 1;
      c.owner = (i % 8 < 4) ? owner : other;
      c.wmask = 32'd1 << word;
      c.be = '1;
      c.wdata = random_line();
      send(c);
      read_line(s, w, 32'd1 << word);
      // clean the granule for the next round
      write_words(s, w, 32'd3 << (2 * g), '1, random_line());
      drain();
    end
  endtask

  task automatic test_ecc_positions();
    for (int round = 0; round < 6; round++) begin
      int s = $urandom_range(NUM_SETS - 1);
      int w = $urandom_range(NUM_WAYS - 1);
      int g = (round == 0) ? 0 : ((round == 1) ? GRANS - 1 : $urandom_range(GRANS - 1));
      bit [1023:0] d = random_line();
      if (round == 2) d = '0;
      if (round == 3) d = '1;
      write_words(s, w, all_words(), '1, d);
      drain();
      // every single-bit position, read, then scrub by a write with no bytes
      for (int p = 0; p < 72; p++) begin
        inject(s, w, g, p);
        read_line(s, w, 32'd1 << (2 * g + (p % 2)));
        read_line(s, w, all_words());
        write_words(s, w, 32'd1 << ((2 * g) ^ 2), '0, '0);
        read_line(s, w, all_words());
        drain();
      end
      // every double-bit position, read, then overwrite the granule whole
      for (int p = 0; p < 72; p++) begin
        for (int q = p + 1; q < 72; q++) begin
          if (round >= 2 && ((p * 72 + q) % 7) != round) continue;
          inject(s, w, g, p);
          inject(s, w, g, q);
          read_line(s, w, 32'd1 << (2 * g));
          write_words(s, w, 32'd3 << (2 * g), '1, random_line());
          drain();
        end
      end
    end
  endtask

  // Corrected and uncorrectable errors in one result: the lowest
  // uncorrectable granule is reported ahead of any corrected one.
  task automatic test_error_priority();
    for (int i = 0; i < 200; i++) begin
      int s = $urandom_range(NUM_SETS - 1);
      int w = $urandom_range(NUM_WAYS - 1);
      int ce_g = $urandom_range(GRANS - 1);
      int ue_g = $urandom_range(GRANS - 1);
      int p = $urandom_range(71);
      int q = (p + 1 + $urandom_range(70)) % 72;
      if (i % 2 == 0) ue_g = (ce_g & ~3) + $urandom_range(3);
      inject(s, w, ce_g, $urandom_range(71));
      if (ue_g != ce_g) begin
        inject(s, w, ue_g, p);
        inject(s, w, ue_g, q);
      end
      if ($urandom_range(3) == 0) inject(s, w, (ce_g + 3) % GRANS, $urandom_range(71));
      read_line(s, w, all_words());
      if (i % 3 == 0) write_words(s, w, 32'd1 << (2 * ce_g), '0, '0);
      read_line(s, w, all_words());
      write_words(s, w, all_words(), '1, random_line());
      drain();
    end
  endtask

  task automatic test_poison();
    for (int i = 0; i < 60; i++) begin
      int   s = $urandom_range(NUM_SETS - 1);
      int   w = $urandom_range(NUM_WAYS - 1);
      int   g = $urandom_range(GRANS - 1);
      cmd_t c = blank(s, w);
      // store poisoned, with or without data bytes
      c.op = OP_WRITE;
      c.wpoison = 16'd1 << g;
      c.wmask = 32'd3 << (2 * g);
      if (i % 2) begin
        c.be = '1;
        c.wdata = random_line();
      end
      send(c);
      read_line(s, w, 32'd3 << (2 * g));
      // a partial write keeps it poisoned
      write_words(s, w, 32'd1 << (2 * g + (i % 2)), '1, random_line());
      read_line(s, w, all_words());
      // an atomic keeps it poisoned
      amo(s, w, 2 * g, A_ADD, i % 2, 64'd5, 64'd0);
      read_line(s, w, 32'd3 << (2 * g));
      drain();
      // poison survives any single upset
      if (i < 8) begin
        for (int p = 0; p < 72; p++) begin
          inject(s, w, g, p);
          read_line(s, w, 32'd3 << (2 * g));
          drain();
          inject(s, w, g, p);
        end
      end else begin
        inject(s, w, g, $urandom_range(71));
        read_line(s, w, all_words());
        drain();
      end
      // a whole-granule write clears it, by data or by owner IDs
      if (i % 3 == 0) begin
        c = blank(s, w);
        c.op = OP_WRITE;
        c.own_mask = 32'd3 << (2 * g);
        c.owner = 5'(i % NUM_CLIENTS);
        send(c);
      end else begin
        write_words(s, w, 32'd3 << (2 * g), '1, random_line());
      end
      read_line(s, w, all_words());
      drain();
    end
  endtask

  task automatic test_amo_edges();
    bit [63:0] edges[12];
    edges[0]  = 64'd0;
    edges[1]  = 64'd1;
    edges[2]  = 64'hFFFF_FFFF_FFFF_FFFF;
    edges[3]  = 64'h7FFF_FFFF_FFFF_FFFF;
    edges[4]  = 64'h8000_0000_0000_0000;
    edges[5]  = 64'h0000_0000_7FFF_FFFF;
    edges[6]  = 64'h0000_0000_8000_0000;
    edges[7]  = 64'h0000_0000_FFFF_FFFF;
    edges[8]  = 64'hFFFF_FFFF_0000_0000;
    edges[9]  = 64'h8000_0000_7FFF_FFFF;
    edges[10] = {$urandom, $urandom};
    edges[11] = 64'h0000_0001_0000_0000;
    for (int op = 0; op < 7; op++) begin
      for (int wide = 0; wide < 2; wide++) begin
        for (int a = 0; a < 12; a++) begin
          for (int b = 0; b < 12; b++) begin
            int s = $urandom_range(NUM_SETS - 1);
            int w = $urandom_range(NUM_WAYS - 1);
            int word = wide ? 2 * $urandom_range(WORDS / 2 - 1) : $urandom_range(WORDS - 1);
            bit [1023:0] d = random_line();
            bit [63:0] cmp = edges[$urandom_range(11)];
            d[32*word+:32] = edges[a][31:0];
            if (wide) d[32*(word+1)+:32] = edges[a][63:32];
            write_words(s, w, all_words(), '1, d);
            if (op == A_CAS && (b % 2 == 0)) cmp = edges[a];
            if (op == A_CAS && wide && b % 4 == 1) cmp = {~edges[a][63:32], edges[a][31:0]};
            amo(s, w, word, 3'(op), wide[0], edges[b], cmp);
            read_line(s, w, wide ? (32'd3 << word) : (32'd1 << word));
          end
        end
      end
    end
    drain();
  endtask

  task automatic test_b3(output real rate);
    longint start;
    int s = $urandom_range(NUM_SETS - 1);
    int w = $urandom_range(NUM_WAYS - 1);
    int word = 2 * $urandom_range(WORDS / 2 - 1);
    drain();
    drive_lag = 3;
    // one word, back to back atomics
    start = cycle;
    for (int i = 0; i < 200; i++) amo(s, w, word, A_ADD, i % 2, 64'(i + 1), 64'd0);
    drain();
    rate = real'(last_result_cycle - start) / 200.0;
    // one row, several granules, mixed operations
    for (int i = 0; i < 400; i++) begin
      int wd = (word & ~7) + $urandom_range(7);
      case ($urandom_range(
          3
      ))
        0:
        amo(s, w, wd & ~1, 3'($urandom_range(6)), $urandom_range(1), {$urandom, $urandom}, {
            $urandom, $urandom});
        1: write_words(s, w, 32'd1 << wd, {$urandom, $urandom, $urandom, $urandom}, random_line());
        2: read_line(s, w, 32'd1 << wd);
        default: amo(s, w, wd, A_CAS, 0, {$urandom, $urandom}, {$urandom, $urandom});
      endcase
    end
    drain();
    drive_lag = 1;
  endtask

  task automatic random_traffic(int count, int hot_lines);
    for (int i = 0; i < count; i++) begin
      int s, w;
      cmd_t c;
      if (hot_lines > 0 && $urandom_range(3) != 0) begin
        int h = $urandom_range(hot_lines - 1);
        s = h % NUM_SETS;
        w = (h * 3) % NUM_WAYS;
      end else begin
        s = $urandom_range(NUM_SETS - 1);
        w = $urandom_range(NUM_WAYS - 1);
      end
      c = blank(s, w);
      case ($urandom_range(
          9
      ))
        0, 1, 2: begin
          c.op = OP_READ;
          c.wmask = ($urandom_range(1) ? (32'd1 << $urandom_range(WORDS - 1)) : $urandom) &
              all_words();
        end
        3, 4: begin
          c.op = OP_WRITE;
          c.wmask = ($urandom_range(1) ? (32'd1 << $urandom_range(WORDS - 1)) : $urandom) &
              all_words();
          c.be = {$urandom, $urandom, $urandom, $urandom};
          c.wdata = random_line();
        end
        5: begin
          c.op = OP_WRITE;
          c.owner = 5'($urandom_range(NUM_CLIENTS - 1));
          c.own_check = $urandom_range(1);
          c.own_mask = ($urandom & $urandom & $urandom) & all_words();
          c.wmask = $urandom & all_words();
          c.be = '1;
          c.wdata = random_line();
          if ($urandom_range(7) == 0) c.wpoison = 16'($urandom);
        end
        default: begin
          int wide = $urandom_range(1);
          int word = wide ? 2 * $urandom_range(WORDS / 2 - 1) : $urandom_range(WORDS - 1);
          amo(s, w, word, 3'($urandom_range(6)), wide[0], {$urandom, $urandom}, $urandom_range(1
              ) ? {ref_raw[line_of(s, w)][word/2]} : {$urandom, $urandom});
          continue;
        end
      endcase
      send(c);
      if ($urandom_range(199) == 0) begin
        drain();
        inject(s, w, $urandom_range(GRANS - 1), $urandom_range(71));
        if ($urandom_range(3) == 0) inject(s, w, $urandom_range(GRANS - 1), $urandom_range(71));
      end
    end
    drain();
  endtask

  // Offered load of one command per cycle in the request mix of the slice
  // throughput target: single-word reads, whole-line reads and five kinds of
  // single-word read-modify-write in equal shares.
  task automatic test_throughput(output real rate);
    longint start;
    int count = 3000;
    drain();
    drive_lag = 3;
    gap_max = 0;
    start = cycle;
    for (int i = 0; i < count; i++) begin
      int   s = $urandom_range(NUM_SETS - 1);
      int   w = $urandom_range(NUM_WAYS - 1);
      int   word = $urandom_range(WORDS - 1);
      cmd_t c = blank(s, w);
      case ($urandom_range(
          6
      ))
        0: begin
          c.op = OP_READ;
          c.wmask = 32'd1 << word;
        end
        1: begin
          c.op = OP_READ;
          c.wmask = all_words();
        end
        2, 3: begin
          c.op = OP_WRITE;
          c.wmask = 32'd1 << word;
          c.be = '1;
          c.wdata = random_line();
          c.own_check = (i % 2);
          c.owner = 5'($urandom_range(NUM_CLIENTS - 1));
        end
        4, 5: begin
          c.op = OP_WRITE;
          c.own_mask = 32'd1 << word;
          c.owner = 5'($urandom_range(NUM_CLIENTS - 1));
        end
        default: begin
          amo(s, w, word, A_ADD, 0, 64'd1, 64'd0);
          continue;
        end
      endcase
      send(c);
    end
    while (send_q.size() != 0) @(posedge clk);
    rate = real'(count) / real'(cycle - start);
    drain();
    drive_lag = 1;
  endtask

  // Release reset and send a command in the first clock cycle after it,
  // which must also be the first cycle with dp_room high.
  task automatic first_cycle_access();
    int s = $urandom_range(NUM_SETS - 1);
    int w = $urandom_range(NUM_WAYS - 1);
    write_words(s, w, all_words(), '1, random_line());
    read_line(s, w, all_words());
    drive_first = 1;
    #2 rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (dp_room !== 1'b1) fail("dp_room low in the first cycle after reset");
    if (dp_cmd_valid !== 1'b1) fail("no command in the first cycle after reset");
    ref_known[line_of(s, w)] = 1;
    drain();
  endtask

  task automatic test_reset_mid_traffic();
    for (int i = 0; i < 300; i++) begin
      int s = $urandom_range(NUM_SETS - 1);
      int w = $urandom_range(NUM_WAYS - 1);
      if (i % 2) write_words(s, w, $urandom & all_words(), '1, random_line());
      else amo(s, w, 0, A_ADD, 1, 64'd1, 64'd0);
    end
    repeat (40 + $urandom_range(40)) @(posedge clk);
    #2;
    rst_n = 1'b0;
    send_q.delete();
    line_q.delete();
    due_q.delete();
    expect_q.delete();
    repeat (3) @(posedge clk);
    if (dp_room !== 1'b0) fail("dp_room high in reset");
    if (dp_res_valid !== 1'b0) fail("result valid in reset");
    for (int l = 0; l < LINES; l++) ref_known[l] = 0;
    first_cycle_access();
    init_lines();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    longint unloaded;
    real hot_rate;
    real mix_rate;
    int first_room;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    build_columns();
    for (int l = 0; l < LINES; l++) ref_known[l] = 0;

    // reset: dp_room stays low, then the first cycle it rises takes a command
    repeat (5) @(posedge clk);
    if (dp_room !== 1'b0) fail("dp_room high in reset");
    first_cycle_access();
    init_lines();
    test_read_all();
    test_latency(unloaded);
    $display("phase byte merge");
    test_byte_merge();
    $display("phase owner IDs");
    test_owner();
    test_vote();
    $display("phase ECC positions");
    test_ecc_positions();
    test_error_priority();
    $display("phase poison");
    test_poison();
    $display("phase atomics");
    test_amo_edges();
    $display("phase B3");
    test_b3(hot_rate);
    $display("phase throughput");
    test_throughput(mix_rate);
    $display("phase random traffic");
    gap_max   = 0;
    drive_lag = 3;
    random_traffic(6000, 6);
    gap_max   = 3;
    drive_lag = 2;
    random_traffic(6000, 0);
    gap_max   = 1;
    drive_lag = 1;
    random_traffic(4000, 3);
    $display("phase reset under traffic");
    gap_max = 0;
    test_reset_mid_traffic();
    random_traffic(2000, 4);
    drain();

    if (expect_q.size() != 0) fail($sformatf("%0d results missing", expect_q.size()));
    $display("results %0d, latency min %0d max %0d cycles, unloaded %0d cycles", results, lat_min,
             lat_max, unloaded);
    $display("hot word atomics: one per %0.2f cycles", hot_rate);
    $display("voted IDs of NUM_CLIENTS or more: %0d", votes_beyond);
    if (NUM_CLIENTS < 32 && votes_beyond == 0)
      fail("no voted ID of NUM_CLIENTS or more was checked");
    $display("request mix: %0.3f commands per cycle accepted", mix_rate);
    if (hot_rate > 2.1) fail($sformatf("hot word atomics one per %0.2f cycles", hot_rate));
    if (mix_rate < 0.85) fail($sformatf("request mix %0.3f commands per cycle", mix_rate));
    errors += shn_tb_verdict_pkg::assert_failures();
    if (errors == 0) begin
      $display("PASS tb_data LINE_BYTES=%0d NUM_CLIENTS=%0d seed %0d", LINE_BYTES, NUM_CLIENTS,
               seed);
      $finish;
    end else begin
      $display("FAIL tb_data LINE_BYTES=%0d: %0d errors", LINE_BYTES, errors);
      $fatal(1);
    end
  end

  initial begin
    #200ms;
    $display("FAIL tb_data: timeout");
    $fatal(1);
  end

endmodule
