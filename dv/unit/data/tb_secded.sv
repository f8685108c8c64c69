// ============================================================================
// tb_secded.sv : SECDED(72,64) encoder and decoder testbench
// ============================================================================


module tb_secded;

  localparam bit [7:0] POISON_SYN = 8'h7F;

  logic [63:0] enc_data;
  logic        enc_poison;
  logic [ 7:0] enc_check;
  logic [63:0] dec_data;
  logic [ 7:0] dec_check;
  logic [63:0] dec_fixed;
  logic        dec_single;
  logic        dec_double;
  logic        dec_poison;
  logic [ 7:0] dec_syndrome;

  shn_secded_enc u_enc (
      .enc_data  (enc_data),
      .enc_poison(enc_poison),
      .enc_check (enc_check)
  );

  shn_secded_dec u_dec (
      .dec_data    (dec_data),
      .dec_check   (dec_check),
      .dec_fixed   (dec_fixed),
      .dec_single  (dec_single),
      .dec_double  (dec_double),
      .dec_poison  (dec_poison),
      .dec_syndrome(dec_syndrome)
  );

  // ---------------------------------------------------------------------------
  // Reference code
  // ---------------------------------------------------------------------------
  bit [7:0] column     [72];
  int       errors = 0;
  int       checks = 0;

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

  // 0 clean, 1 correctable at position pos, 2 uncorrectable
  function automatic int ref_class(bit [7:0] s, output int pos);
    pos = -1;
    if (s == 0) return 0;
    for (int i = 0; i < 72; i++) begin
      if (column[i] == s) begin
        pos = i;
        return 1;
      end
    end
    return 2;
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR: %s", msg);
  endfunction

  task automatic encode(bit [63:0] d, bit p, output bit [7:0] c);
    enc_data   = d;
    enc_poison = p;
    #1;
    c = enc_check;
  endtask

  // Decode a stored word and compare with the reference classification.
  task automatic decode_check(bit [63:0] d, bit [7:0] c, bit [63:0] want, bit want_valid,
                              string what);
    int pos, cls;
    bit [7:0] s = c ^ ref_check(d);
    dec_data  = d;
    dec_check = c;
    #1;
    checks++;
    cls = ref_class(s, pos);
    if (dec_syndrome !== s) fail($sformatf("%s: syndrome %h, expected %h", what, dec_syndrome, s));
    if (dec_single !== (cls == 1) || dec_double !== (cls == 2))
      fail($sformatf("%s: single %b double %b, class %0d", what, dec_single, dec_double, cls));
    if (dec_poison !== (s == POISON_SYN)) fail($sformatf("%s: poison flag %b", what, dec_poison));
    if (cls == 1 && pos < 64 && dec_fixed !== (d ^ (64'd1 << pos)))
      fail($sformatf("%s: corrected %h, expected bit %0d flipped", what, dec_fixed, pos));
    if (cls == 1 && pos >= 64 && dec_fixed !== d)
      fail($sformatf("%s: check-bit error altered data", what));
    if (cls == 0 && dec_fixed !== d) fail($sformatf("%s: clean data altered", what));
    if (cls != 2 && want_valid && dec_fixed !== want)
      fail($sformatf("%s: corrected %h, expected %h", what, dec_fixed, want));
    if (cls == 2 && dec_fixed !== d) fail($sformatf("%s: uncorrectable data altered", what));
  endtask

  function automatic bit [71:0] flip(int p);
    return 72'd1 << p;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic run_all();
    bit [63:0] values[$];
    bit [ 7:0] c;
    build_columns();

    // code structure: distinct odd-weight columns, none equal to the poison mask
    for (int i = 0; i < 72; i++) begin
      if ($countones(column[i]) % 2 != 1) fail($sformatf("column %0d has even weight", i));
      if (column[i] == POISON_SYN) fail($sformatf("column %0d equals the poison mask", i));
      for (int j = i + 1; j < 72; j++)
      if (column[i] == column[j]) fail($sformatf("columns %0d and %0d equal", i, j));
    end

    // encoder against the reference on unit vectors and linearity
    for (int i = 0; i < 64; i++) begin
      encode(64'd1 << i, 0, c);
      if (c !== column[i])
        fail($sformatf("encoder column %0d is %h, expected %h", i, c, column[i]));
    end

    // decoder classification of every syndrome (data zero, check = syndrome);
    // the syndrome of a stored word does not depend on its data, so this
    // covers every data value
    for (int s = 0; s < 256; s++) decode_check(64'd0, 8'(s), 64'd0, 0, $sformatf("syndrome %h", s));

    values.push_back(64'd0);
    values.push_back(64'hFFFF_FFFF_FFFF_FFFF);
    values.push_back(64'hAAAA_AAAA_AAAA_AAAA);
    values.push_back(64'h5555_5555_5555_5555);
    for (int i = 0; i < 64; i++) values.push_back(64'd1 << i);
    for (int i = 0; i < 60; i++) values.push_back({$urandom, $urandom});

    foreach (values[v]) begin
      bit [63:0] d = values[v];
      bit [71:0] word;
      bit [ 7:0] pc;
      encode(d, 0, c);
      if (c !== ref_check(d))
        fail($sformatf("encode %h gives %h, expected %h", d, c, ref_check(d)));
      word = {c, d};
      decode_check(d, c, d, 1, "clean");

      // every single and every double position
      for (int p = 0; p < 72; p++) begin
        bit [71:0] bad = word ^ flip(p);
        decode_check(bad[63:0], bad[71:64], d, 1, $sformatf("single %0d of %h", p, d));
        if (v < 12 || v % 16 == 0) begin
          for (int q = p + 1; q < 72; q++) begin
            bit [71:0] bad2 = bad ^ flip(q);
            decode_check(bad2[63:0], bad2[71:64], d, 0, $sformatf("double %0d %0d of %h", p, q, d));
            if (!dec_double) fail($sformatf("double %0d %0d of %h not uncorrectable", p, q, d));
          end
        end
      end

      // poisoned store: uncorrectable as stored and after any one upset
      encode(d, 1, pc);
      if (pc !== (c ^ POISON_SYN)) fail($sformatf("poisoned check of %h is %h", d, pc));
      decode_check(d, pc, d, 0, "poisoned");
      if (!dec_double || !dec_poison) fail($sformatf("poisoned %h not flagged", d));
      for (int p = 0; p < 72; p++) begin
        bit [71:0] bad = {pc, d} ^ flip(p);
        decode_check(bad[63:0], bad[71:64], d, 0, $sformatf("poisoned single %0d of %h", p, d));
        if (!dec_double || dec_single)
          fail($sformatf("poisoned %h with bit %0d flipped is not uncorrectable", d, p));
      end
    end

  endtask

  initial begin
    void'($urandom(7));
    run_all();
    $display("secded checks %0d", checks);
    errors += shn_tb_verdict_pkg::assert_failures();
    if (errors == 0) begin
      $display("PASS tb_secded");
      $finish;
    end else begin
      $display("FAIL tb_secded: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
