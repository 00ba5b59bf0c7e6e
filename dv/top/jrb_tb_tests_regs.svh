// REGISTER READ-BACK
typedef struct {
  logic [15:0] address;
  logic [31:0] mask;
  string       name;
} field_t;

// Writable fields of the register map with their widths, as the interface document gives them.
function automatic void writable_fields(ref field_t fields[$]);
  fields = {};
  fields.push_back('{REG_IRQ_MASK, 32'h7, "IRQ_MASK"});
  fields.push_back('{REG_JOB_MODE, 32'h00FF_FF0F, "JOB_MODE"});
  fields.push_back('{REG_JOB_ILV, 32'h3FFF, "JOB_ILV"});
  fields.push_back('{REG_JOB_QMAP, 32'h00FF_FFFF, "JOB_QMAP"});
  fields.push_back('{REG_JOB_NLEN, 32'h1F, "JOB_NLEN"});
  fields.push_back('{REG_JOB_NSEQ, 32'h1FF, "JOB_NSEQ"});
  fields.push_back('{REG_JOB_SHOTS, 32'hFFFF, "JOB_SHOTS"});
  fields.push_back('{REG_JOB_SEED_LO, 32'hFFFF_FFFF, "JOB_SEED_LO"});
  fields.push_back('{REG_JOB_SEED_HI, 32'hFFFF_FFFF, "JOB_SEED_HI"});
  for (int i = 0; i < 16; i++) begin
    fields.push_back('{REG_JOB_LEN0 + 16'(4 * i), 32'h1FFF, $sformatf("JOB_LEN[%0d]", i)});
  end
  fields.push_back('{REG_RO_DELAY, 32'hFFFF, "RO_DELAY"});
  fields.push_back('{REG_REP_DELAY, 32'hFFFF_FFFF, "REP_DELAY"});
  fields.push_back('{REG_SETTLE, 32'hFFFF, "SETTLE"});
  for (int q = 0; q < 8; q++) begin
    fields.push_back('{REG_NCO_FTW0 + 16'(4 * q), 32'hFFFF_FFFF, $sformatf("NCO_FTW[%0d]", q)});
    fields.push_back('{REG_NCO_PHASE0 + 16'(4 * q), 32'hFFFF_FFFF, $sformatf("NCO_PHASE[%0d]", q)});
    fields.push_back('{REG_DISC_COEF0 + 16'(4 * q), 32'hFFFF_FFFF, $sformatf("DISC_COEF[%0d]", q)});
    fields.push_back('{REG_DISC_THRESH0 + 16'(4 * q), 32'hFFFF_FFFF,
                     $sformatf("DISC_THRESH[%0d]", q)});
  end
endfunction

// Every writable field on an idle engine takes two patterns and reads them back masked to its
// width. Durations and RO_BEATS have range checks and are read back with values inside them.
task automatic test_regs_readback();
  /*verilator no_inline_task*/
  field_t fields[$];
  logic [31:0] pattern[2];
  logic [31:0] word;
  setup(default_cal());
  writable_fields(fields);
  pattern[0] = 32'hA5C3_5A3C;
  pattern[1] = 32'h5A3C_A5C3;
  foreach (fields[i]) begin
    foreach (pattern[k]) begin
      u_axil.write_ok(fields[i].address, pattern[k] ^ 32'(i * 32'h0101_0101));
      u_axil.read_ok(fields[i].address, word);
      check(word === ((pattern[k] ^ 32'(i * 32'h0101_0101)) & fields[i].mask), $sformatf(
            "%s read 0x%0h after writing 0x%0h",
            fields[i].name,
            word,
            pattern[k] ^ 32'(i * 32'h0101_0101)
            ));
    end
  end
  foreach (pattern[k]) begin
    logic [31:0] value;
    value = 32'(4 + k * 200 + 17);
    u_axil.write_ok(REG_DUR_X90, value);
    u_axil.read_expect(REG_DUR_X90, value, RESP_OKAY);
    u_axil.write_ok(REG_DUR_X180, value + 1);
    u_axil.read_expect(REG_DUR_X180, value + 1, RESP_OKAY);
    u_axil.write_ok(REG_DUR_CZ, value + 2);
    u_axil.read_expect(REG_DUR_CZ, value + 2, RESP_OKAY);
    u_axil.write_ok(REG_RO_BEATS, 32'(1 + k * 1023));
    u_axil.read_expect(REG_RO_BEATS, 32'(1 + k * 1023), RESP_OKAY);
  end
endtask

// A master may present its next write while the previous one waits for B. Each write must land
// at its own address.
task automatic test_axil_overlap();
  /*verilator no_inline_task*/
  logic [1:0] first_resp;
  logic [1:0] second_resp;
  setup(default_cal());
  for (int i = 0; i < 8; i++) begin
    logic [15:0] first_addr;
    logic [15:0] second_addr;
    first_addr  = REG_NCO_FTW0 + 16'(4 * i);
    second_addr = REG_NCO_PHASE0 + 16'(4 * ((i + 3) % 8));
    u_axil.write_overlapped(first_addr, 32'h1000_0000 + 32'(i), second_addr, 32'h2000_0000 + 32'(i),
                            first_resp, second_resp);
    check(first_resp === RESP_OKAY && second_resp === RESP_OKAY, $sformatf(
          "overlapped writes %0d answered %0d and %0d", i, first_resp, second_resp));
    u_axil.read_expect(first_addr, 32'h1000_0000 + 32'(i), RESP_OKAY);
    u_axil.read_expect(second_addr, 32'h2000_0000 + 32'(i), RESP_OKAY);
  end
endtask
