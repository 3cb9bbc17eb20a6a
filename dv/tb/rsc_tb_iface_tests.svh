// Ring, descriptor and statistics tests

// Reserved descriptor bits all ones or random on a model case and on ENCODE jobs
task automatic test_desc_reserved();
  int unsigned ones = 0;
  int unsigned random = 0;

  reserved_fill_on = 1'b1;
  reserved_fill_count = 0;
  note("model case with reserved bits set in every descriptor");
  test_model_case();
  if (!rings_set) return;

  note("encodes with reserved bits set");
  for (int j = 0; j < 2; j++) begin
    logic [63:0] words[$];
    bit frame[$];
    int unsigned frames_before = sink.frames();
    job_t job = encode_job(words);
    post(job);
    reap(1);
    encode_frame(slots[0], words, outer_rows, case_get("nu_outer"), inner_rows, case_get("nu_inner"), {
                 32'(case_get("marker_hi")), 32'(case_get("marker_lo"))}, frame);
    check_frame(frames_before, frame, 1'b0, "encode with reserved descriptor bits");
  end
  reserved_fill_on = 1'b0;

  // Count the descriptors that carried every reserved bit and those with a random mix
  foreach (jobs[j]) begin
    logic [63:0] entry = SQ_BASE + 64'(32 * jobs[j].index);
    logic [63:0] word0 = mem.peek(entry) & DESC_WORD0_RESERVED;
    logic [63:0] word3 = mem.peek(entry + 24);
    if (word0 == DESC_WORD0_RESERVED && word3 == '1) ones++;
    else if (word3 != 0) random++;
  end
  note($sformatf("%0d descriptors with every reserved bit set, %0d with random reserved bits", ones, random));
  if (ones == 0 || random == 0) fail("the descriptors did not carry both reserved fills");
endtask

task automatic run_iface_test(string name);
  case (name)
    "desc_reserved": test_desc_reserved();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
