module tb_boundary2q;
  import jrb_model_dpi::*;

  localparam int RB2_LIMIT = 11520;
  localparam int INDICES = 4;

  int errors = 0;
  int checks = 0;

  function automatic void check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      $error("%s", what);
      errors++;
    end
  endfunction

  // Checks one two-qubit line of the list against the candidate rule and the model lane.
  function automatic void check_case(input string name, input int group, input int unsigned seed_hi,
                                     input int unsigned seed_lo, input int unsigned word,
                                     input int index[INDICES]);
    int unsigned state[4];
    int unsigned first_word;
    int candidate[2];
    int accepted;
    int next;
    chandle lane;

    // first word and its candidates
    jrb_block_state(seed_lo, seed_hi, group, 0, 0, state[0], state[1], state[2], state[3]);
    lane = jrb_lane_new(1, state[0], state[1], state[2], state[3]);
    first_word = jrb_xoshiro_next(state[0], state[1], state[2], state[3]);
    check(first_word == word, $sformatf(
          "%s: first word %08h, the list gives %08h", name, first_word, word));
    candidate[0] = int'(word[13:0]);
    candidate[1] = int'(word[27:14]);
    check(
        (candidate[0] == RB2_LIMIT && candidate[1] == RB2_LIMIT - 1) ||
              (candidate[0] == RB2_LIMIT - 1 && candidate[1] == RB2_LIMIT),
        $sformatf(
        "%s: candidates %0d and %0d are not the boundary pair", name, candidate[0], candidate[1]));
    accepted = candidate[0] < RB2_LIMIT ? candidate[0] : candidate[1];
    check(index[0] == accepted, $sformatf(
          "%s: list gives first index %0d, the candidate rule %0d", name, index[0], accepted));

    // model lane
    for (int i = 0; i < INDICES; i++) begin
      next = jrb_lane_next(lane);
      check(next == index[i], $sformatf(
            "%s: model index %0d is %0d, the list gives %0d", name, i, next, index[i]));
      if (i == 0)
        check(jrb_lane_words(lane) == 1, $sformatf(
              "%s: first index took %0d words", name, jrb_lane_words(lane)));
    end
    jrb_lane_free(lane);
    $display("%s: pair %0d seed %08h_%08h word %08h indices %0d %0d %0d %0d", name, group, seed_hi,
             seed_lo, word, index[0], index[1], index[2], index[3]);
  endfunction

  initial begin
    string path;
    string line;
    string name;
    int fd;
    int fields;
    integer mode2q;  // four-state, so that a field read as x is caught
    integer group;
    logic [31:0] seed_hi;
    logic [31:0] seed_lo;
    logic [31:0] word;
    integer index[INDICES];
    int known[INDICES];
    int cases;

    if (!$value$plusargs("BOUNDARY_FILE=%s", path)) path = "dv/tests/cases/rejection_boundary.txt";
    fd = $fopen(path, "r");
    check(fd != 0, $sformatf("cannot open %s", path));
    cases = 0;
    while (fd != 0 && $fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      fields = $sscanf(
          line,
          "%s %d %d %h %h %h %d %d %d %d",
          name,
          mode2q,
          group,
          seed_hi,
          seed_lo,
          word,
          index[0],
          index[1],
          index[2],
          index[3]
      );
      if (fields == 10 && $isunknown(
              {mode2q, group, seed_hi, seed_lo, word, index[0], index[1], index[2], index[3]}
          ))
        fields = -1;
      check(fields == 10, $sformatf("%s: cannot parse line: %s", path, line));
      if (fields != 10 || mode2q != 1) continue;
      check(group >= 0 && group < 4, $sformatf("%s: pair %0d out of range", name, group));
      foreach (index[i]) known[i] = int'(index[i]);
      check_case(name, int'(group), seed_hi, seed_lo, word, known);
      cases++;
    end
    if (fd != 0) $fclose(fd);
    check(cases == 2, $sformatf("%0d two-qubit cases in %s, expected 2", cases, path));

    if (errors == 0) $display("TEST PASSED: cases_boundary2q, %0d checks", checks);
    else begin
      $display("TEST FAILED: cases_boundary2q with %0d errors", errors);
      $fatal(1, "test failed");
    end
  end

endmodule
