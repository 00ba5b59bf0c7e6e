// REJECTION BOUNDARY
// The seeds are read from dv/tests/cases/rejection_boundary.txt. In each listed block (sequence 0,
// length index 0) the first output word of the group rejects a 24 right before it accepts a 23.
localparam int BOUNDARY_INDICES = 4;

typedef struct {
  string       name;
  int          mode2q;
  int          group;
  int unsigned seed_hi;
  int unsigned seed_lo;
  int unsigned word;
  int          index[BOUNDARY_INDICES];
} boundary_case_t;

// Reads every case of the list, 0 if the file is missing or a line does not parse.
task automatic read_boundary_cases(input string path, output boundary_case_t cases[$],
                                   output bit ok);
  /*verilator no_inline_task*/
  string line;
  int fd;
  int fields;
  boundary_case_t entry;
  integer mode2q;  // four-state, so that a field read as x is caught
  integer group;
  logic [31:0] seed_hi;
  logic [31:0] seed_lo;
  logic [31:0] word;
  integer index[BOUNDARY_INDICES];
  cases.delete();
  ok = 0;
  fd = $fopen(path, "r");
  check(fd != 0, $sformatf("cannot open %s", path));
  if (fd == 0) return;
  ok = 1;
  while ($fgets(
      line, fd
  ) > 0) begin
    if (line.len() < 2 || line[0] == "#") continue;
    fields = $sscanf(
        line,
        "%s %d %d %h %h %h %d %d %d %d",
        entry.name,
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
    if (fields != 10) begin
      ok = 0;
      continue;
    end
    entry.mode2q  = int'(mode2q);
    entry.group   = int'(group);
    entry.seed_hi = seed_hi;
    entry.seed_lo = seed_lo;
    entry.word    = word;
    foreach (index[i]) entry.index[i] = int'(index[i]);
    cases.push_back(entry);
  end
  $fclose(fd);
endtask

function automatic job_desc_t boundary_job(input int id, input boundary_case_t entry);
  job_desc_t job = rb_job(id, 8'hFF, 3, 1, 3);
  job.seed_lo = entry.seed_lo;
  job.seed_hi = entry.seed_hi;
  job.len[0]  = 3;
  job.len[1]  = 1;
  job.len[2]  = 2;
  return job;
endfunction

// Walks the job in the model and checks each boundary shot's Cliffords and first AWG beat.
function automatic void check_boundary_shots(input job_desc_t job, input boundary_case_t entry,
                                             input logic [63:0] first_beats[$],
                                             input int first_shot);
  chandle model;
  int shot;
  int boundary_shots;
  int decomposition;
  int qubit;
  int played;
  int number;
  int length;
  int cliffords;
  logic [7:0] slot;
  logic [7:0] wanted;
  int unsigned state[4];
  logic [31:0] word;
  int position;
  model = jrb_job_new(
      int'(job.mode),
      int'(job.mask),
      job.qmap,
      int'(job.ilv_en),
      int'(job.ilv_idx),
      int'(job.reset_en),
      int'(job.job_id),
      int'(job.nlen),
      int'(job.nseq),
      int'(job.shots),
      job.seed_lo,
      job.seed_hi
  );
  for (int i = 0; i < 16; i++) jrb_job_set_len(model, i, int'(job.len[i]));
  jrb_job_set_dur(model, int'(cal.dur_x90), int'(cal.dur_x180), int'(cal.dur_cz));
  check(!jrb_job_bad(model), $sformatf("%s: model refuses the job", entry.name));

  // first output word, a rejected 24 right before the first accepted 23
  jrb_block_state(entry.seed_lo, entry.seed_hi, entry.group, 0, 0, state[0], state[1], state[2],
                  state[3]);
  word = jrb_xoshiro_next(state[0], state[1], state[2], state[3]);
  check(word == entry.word, $sformatf(
        "%s: first word %08h in the model, %08h in the list", entry.name, word, entry.word));
  position = 0;
  while (position < 4 && word[5*position+:5] >= 24) position++;
  check(position > 0 && position < 4 && word[5*position+:5] == 23 && word[5*(position-1)+:5] == 24,
        $sformatf(
        "%s: first word %08h has no rejected 24 before its first accepted 23", entry.name, word));

  // first op of the boundary Clifford, as the qubit's beat 0 slot
  qubit = (job.qmap >> (3 * entry.group)) & 7;
  decomposition = jrb_c1_dec(entry.index[0]);
  check(decomposition[13:12] != 0, $sformatf(
        "%s: index %0d has no pulse to see at beat 0", entry.name, entry.index[0]));
  wanted = {3'd0, 2'(decomposition[11:10]), 3'(decomposition[9:7])};

  shot = first_shot;
  boundary_shots = 0;
  while (jrb_job_next_shot(
      model
  ) != 0) begin
    number = jrb_shot_num(model);
    if (jrb_shot_seq(model) == 0 && jrb_shot_len_idx(model) == 0) begin
      boundary_shots++;
      length = jrb_shot_length(model);
      cliffords = jrb_shot_ncliff(model, entry.group);
      check(length == 3 && cliffords == 4, $sformatf(
            "%s: boundary block of length %0d plays %0d Cliffords", entry.name, length, cliffords));
      for (int i = 0; i < 3; i++) begin
        played = jrb_shot_cliff(model, entry.group, i);
        check(played == entry.index[i], $sformatf(
              "%s: shot %0d Clifford %0d is %0d in the model, %0d in the list",
              entry.name,
              number,
              i,
              played,
              entry.index[i]
              ));
      end
      if (shot < first_beats.size()) begin
        slot = first_beats[shot][8*qubit+:8];
        check(slot == wanted, $sformatf(
              "%s: shot %0d beat 0 slot %0d is %02h, C(%0d) starts with %02h",
              entry.name,
              number,
              qubit,
              slot,
              entry.index[0],
              wanted
              ));
      end
    end
    check(shot < first_beats.size(), $sformatf("%s: shot %0d never started", entry.name, shot));
    shot++;
  end
  check(boundary_shots == int'(job.shots), $sformatf(
        "%s: %0d boundary shots in the model", entry.name, boundary_shots));
  jrb_job_free(model);
endfunction

task automatic test_rejection_boundary();
  /*verilator no_inline_task*/
  string path;
  bit ok;
  boundary_case_t cases[$];
  boundary_case_t single[$];
  job_desc_t jobs[$];
  int first_shot[$];
  logic [63:0] first_beats[$];
  int shots;
  if (!$value$plusargs("BOUNDARY_FILE=%s", path)) path = "dv/tests/cases/rejection_boundary.txt";
  read_boundary_cases(path, cases, ok);
  if (!ok) bail("the boundary list is missing or unreadable");

  // single-qubit cases, both must be listed
  foreach (cases[i]) if (cases[i].mode2q == 0) single.push_back(cases[i]);
  check(single.size() == 2, $sformatf(
        "%0d single-qubit cases in %s, expected 2", single.size(), path));
  foreach (single[i]) begin
    check(single[i].group >= 0 && single[i].group < 8, $sformatf(
          "%s: group %0d out of range", single[i].name, single[i].group));
    check(single[i].index[0] == 23, $sformatf(
          "%s: first index %0d, the boundary case needs 23", single[i].name, single[i].index[0]));
  end

  u_sb.expect_survival = 1;
  u_awg.ready_percent  = 80;
  setup(default_cal());
  clear_errors();

  // first beat of every shot, in start order
  fork
    forever begin
      @(posedge clk);
      if (m_axis_awg_tvalid && m_axis_awg_tready && m_axis_awg_tuser)
        first_beats.push_back(m_axis_awg_tdata);
    end
  join_none

  // The first job can start while the second is being staged.
  shots = 0;
  foreach (single[i]) begin
    jobs.push_back(boundary_job(171 + i, single[i]));
    first_shot.push_back(shots);
    shots += 3 * 3;
    push(jobs[i]);
  end
  wait_done(200000);
  disable fork;
  check(first_beats.size() == shots, $sformatf(
        "%0d shots started, expected %0d", first_beats.size(), shots));

  foreach (single[i]) begin
    check_boundary_shots(jobs[i], single[i], first_beats, first_shot[i]);
    $display("[%0d] %s: group %0d seed %08h_%08h starts with C(%0d)", cycle, single[i].name,
             single[i].group, single[i].seed_hi, single[i].seed_lo, single[i].index[0]);
  end
endtask
