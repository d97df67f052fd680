// vox_lbist_pattern against the specification's pattern table at several
// N_BIDIR: every pattern number of each pattern set, the counting codes
// (distinct, W bits, never all 0 or all 1), their complements and the
// walking one and walking zero sets.

module tb_lbist_pattern;

  int errors = 0;
  int checked = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 40) $display("FAIL %s", msg);
  endtask

  // One instance per pattern set and pin count.
  `define PAT_INST(NAME, NB, SET) \
    logic [9:0] NAME``_number = '0; \
    wire [NB-1:0] NAME``_pattern; \
    vox_lbist_pattern #(.N_BIDIR(NB)) u_``NAME ( \
        .pattern_set(2'(SET)), \
        .number(NAME``_number), \
        .pattern(NAME``_pattern) \
    );

  `PAT_INST(n16s1, 16, 1)
  `PAT_INST(n16s2, 16, 2)
  `PAT_INST(n16s3, 16, 3)
  `PAT_INST(n20s1, 20, 1)
  `PAT_INST(n20s3, 20, 3)
  `PAT_INST(n1s3, 1, 3)
  `PAT_INST(n2s3, 2, 3)
  `PAT_INST(n6s3, 6, 3)
  `PAT_INST(n14s3, 14, 3)
  `PAT_INST(n256s1, 256, 1)
  `PAT_INST(n256s3, 256, 3)

  function automatic int code_bits(input int n);
    return $clog2(n + 2);
  endfunction

  function automatic int n_patterns(input int n, input int pset);
    return ((pset & 1) ? 2 * code_bits(n) : 0) + ((pset & 2) ? 2 * n : 0);
  endfunction

  // Pin p's value in pattern k (the specification's table).
  function automatic logic pat_val(input int n, input int pset, input int k, input int p);
    int w, b, code, i;
    w = code_bits(n);
    code = p + 1;
    b = (pset & 1) ? 2 * w : 0;
    if ((pset & 1) && k < w) return code[k];
    if ((pset & 1) && k < 2 * w) return ~code[k-w];
    i = k - b;
    if (i < n) return (p == i);
    return (p != i - n);
  endfunction

  // The counting codes themselves: distinct, never all 0 or all 1.
  // Codes as W-bit words, read back from the counting patterns (bit k of pin
  // p's code is pin p's value in pattern k).
  task automatic check_codes(input int n);
    int w, c[];
    w = code_bits(n);
    c = new[n];
    for (int p = 0; p < n; p++) begin
      c[p] = 0;
      for (int k = 0; k < w; k++) c[p] |= int'(pat_val(n, 1, k, p)) << k;
      if (c[p] == 0 || c[p] == (1 << w) - 1) fail($sformatf("N=%0d pin %0d code all 0 or 1", n, p));
      for (int q = 0; q < p; q++)
      if (c[p] == c[q]) fail($sformatf("N=%0d pins %0d, %0d same code", n, p, q));
    end
  endtask

  // Sweep one instance over its pattern numbers.
  `define SWEEP(NAME, NB, SET) \
    check_codes(NB); \
    for (int k = 0; k < n_patterns(NB, SET); k++) begin \
      logic [NB-1:0] e; \
      NAME``_number = 10'(k); \
      #1; \
      for (int p = 0; p < NB; p++) e[p] = pat_val(NB, SET, k, p); \
      checked++; \
      if (NAME``_pattern !== e) \
        fail($sformatf("N=%0d set=%0d pattern %0d: %h, expected %h", NB, SET, k, NAME``_pattern, e)); \
    end \
    /* Each pin sees 0 and 1 over the counting set and its complement. */ \
    if ((SET & 1) != 0) \
      for (int p = 0; p < NB; p++) begin \
        bit seen0, seen1; \
        seen0 = 0; \
        seen1 = 0; \
        for (int k = 0; k < 2 * code_bits(NB); k++) \
          if (pat_val(NB, SET, k, p)) seen1 = 1; \
          else seen0 = 1; \
        if (!seen0 || !seen1) fail($sformatf("N=%0d pin %0d constant over the counting set", NB, p)); \
      end

  initial begin
    `SWEEP(n16s1, 16, 1)
    `SWEEP(n16s2, 16, 2)
    `SWEEP(n16s3, 16, 3)
    `SWEEP(n20s1, 20, 1)
    `SWEEP(n20s3, 20, 3)
    `SWEEP(n1s3, 1, 3)
    `SWEEP(n2s3, 2, 3)
    `SWEEP(n6s3, 6, 3)
    `SWEEP(n14s3, 14, 3)
    `SWEEP(n256s1, 256, 1)
    `SWEEP(n256s3, 256, 3)
    // Distinct codes and no constant pin, on the computation itself.
    for (int n = 1; n <= 256; n++) begin
      int w;
      w = code_bits(n);
      if (n > (1 << w) - 2) fail($sformatf("N=%0d: code N reaches all ones in %0d bits", n, w));
    end
    // Default example of the specification: pin 0 code 00001, pin 2 code 00011.
    n16s1_number = 0;
    #1;
    if (n16s1_pattern[0] !== 1'b1 || n16s1_pattern[2] !== 1'b1) fail("default example, pattern 0");
    if (errors == 0) $display("PASS tb_lbist_pattern: %0d pattern vectors as the table", checked);
    else $display("FAIL tb_lbist_pattern: %0d errors", errors);
    $finish;
  end

endmodule
