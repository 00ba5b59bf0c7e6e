// COVERAGE CLOSURE
// Byte-lane writes to staging registers: each register starts from a known word, takes every
// strobe pattern twice (a word and its complement), and must read back the strobed bytes new and
// the others kept, masked to the register's fields.
task automatic cov_strobe_patterns(input logic [15:0] address, input logic [31:0] mask,
                                   input string name);
  /*verilator no_inline_task*/
  logic [31:0] expected;
  logic [31:0] word;
  logic [31:0] data;
  logic [31:0] lanes;
  logic [ 1:0] resp;
  u_axil.write_ok(address, 32'h0);
  expected = 32'h0;
  for (int step = 0; step < 32; step++) begin
    logic [3:0] strobe;
    strobe = 4'(step);
    data   = 32'h9D3B_6E51 ^ 32'(step * 32'h1111_1111);
    if (step >= 16) data = ~data;
    lanes = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    u_axil.write(address, data, strobe, resp);
    check(resp === RESP_OKAY, $sformatf("%s write with strobe %04b answered %0d", name, strobe,
                                        resp));
    expected = ((expected & ~lanes) | (data & lanes)) & mask;
    u_axil.read_ok(address, word);
    check(word === expected, $sformatf("%s read 0x%0h after strobe %04b, expected 0x%0h", name,
                                       word, strobe, expected));
  end
endtask

task automatic test_cov_strobes();
  /*verilator no_inline_task*/
  cov_strobe_patterns(REG_JOB_MODE, 32'h00FF_FF0F, "JOB_MODE");
  cov_strobe_patterns(REG_JOB_QMAP, 32'h00FF_FFFF, "JOB_QMAP");
  cov_strobe_patterns(REG_JOB_SHOTS, 32'h0000_FFFF, "JOB_SHOTS");
  cov_strobe_patterns(REG_JOB_SEED_LO, 32'hFFFF_FFFF, "JOB_SEED_LO");
endtask

// A weight read and a weight write of another entry overlap on the idle engine, the read
// starting from before the write's AW to after its B. Both are served with OKAY, and the read
// returns the entry's earlier word.
task automatic test_cov_weight_overlap();
  /*verilator no_inline_task*/
  logic [31:0] word;
  logic [ 1:0] read_resp;
  logic [ 1:0] write_resp;
  logic [15:0] read_address;
  logic [15:0] write_address;
  logic [31:0] write_value;
  int          q;
  int          n;
  for (int lag = -4; lag <= 14; lag++) begin
    q = (lag + 4) % 8;
    n = 2 * (lag + 4);
    write_weight(q, n, 32'h1357_0000 + 32'(lag + 4));
    read_address  = REG_WEIGHT0 + 16'(32'h1000 * q + 4 * n);
    write_address = REG_WEIGHT0 + 16'(32'h1000 * q + 4 * (n + 1));
    write_value   = 32'h2468_0000 + 32'(lag + 4);
    fork
      begin
        if (lag < 0) repeat (-lag) @(negedge clk);
        u_axil.write(write_address, write_value, 4'hF, write_resp);
      end
      begin
        if (lag > 0) repeat (lag) @(negedge clk);
        u_axil.read(read_address, word, read_resp);
      end
    join
    check(write_resp === RESP_OKAY, $sformatf("weight write at lag %0d answered %0d", lag,
                                              write_resp));
    check(read_resp === RESP_OKAY && word === weight_shadow[q][n], $sformatf(
          "weight read at lag %0d answered %0d with 0x%0h, expected 0x%0h",
          lag,
          read_resp,
          word,
          weight_shadow[q][n]
          ));
    weight_shadow[q][n+1] = write_value;
    weight_known[q][n+1]  = 1;
    u_axil.read_expect(write_address, write_value, RESP_OKAY);
  end
endtask

task automatic run_cov_test(input string name);
  /*verilator no_inline_task*/
  case (name)
    "top_cov_strobes": test_cov_strobes();
    "top_cov_weight_overlap": test_cov_weight_overlap();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
endtask
