// Directed and random testbench of tnv_fn and the numbering functions of tnv_fn_pkg
module tb_fn;
  import tnv_pkg::*;
  import tnv_fn_pkg::*;

  localparam tnv_cfg_t Cfg = TNV_ENTERPRISE;
  localparam int NumFn = Cfg.num_fn;
  localparam int NumVec = Cfg.num_vec;
  localparam int IoPool = Cfg.num_q - Cfg.num_fn;
  localparam int RandomRounds = 300;
  localparam int WatchdogCycles = 200000;

  logic clk;
  logic rst_n;
  longint cycle;

  logic fn_cfg_valid;
  logic [FnW-1:0] fn_cfg_fn;
  tnv_be_fn_t fn_cfg;
  tnv_fn_ctl_t fn_ctl[NumFn];
  logic [NumFn-1:0] fn_stop;
  tnv_be_fn_t fn_map[NumFn];
  tnv_vec_owner_t vec_owner[NumVec];
  logic cfg_fault;

  tnv_fn #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fn_cfg_valid(fn_cfg_valid),
      .fn_cfg_fn(fn_cfg_fn),
      .fn_cfg(fn_cfg),
      .fn_ctl(fn_ctl),
      .fn_stop(fn_stop),
      .fn_map(fn_map),
      .vec_owner(vec_owner),
      .cfg_fault(cfg_fault)
  );

  int checks_failed;
  int tests_passed;
  int tests_failed;
  int faults_seen;
  int faults_expected;

  // Reference table: the last accepted message of each function
  typedef struct {
    bit valid;
    int io_base;
    int io_count;
    int vec_base;
    int vec_count;
    int quota;
  } ref_entry_t;

  ref_entry_t model[NumFn];

  // Functions marked ready while others are configured
  int ready_fns[5] = '{0, 1, 3, 4, 5};

  function automatic void check(input bit cond, input string what);
    if (!cond) begin
      checks_failed++;
      $error("tb_fn: %s", what);
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("tb_fn: watchdog expired at cycle %0d", cycle);
      $fatal(1, "tb_fn: hung");
    end
    if (rst_n && cfg_fault) faults_seen++;
  end

  task automatic finish_test(input string name, input int failed_at_start);
    check(faults_seen == faults_expected, $sformatf(
          "%s: %0d faults reported, %0d expected", name, faults_seen, faults_expected));
    if (checks_failed == failed_at_start) begin
      tests_passed++;
      $display("tb_fn: PASS %s", name);
    end else begin
      tests_failed++;
      $display("tb_fn: FAIL %s", name);
    end
  endtask

  function automatic void model_reset();
    for (int f = 0; f < NumFn; f++) model[f] = '{0, 0, 0, 0, 0, 0};
    model[0] = '{1, 0, 64, 0, 65, 1024};
  endfunction

  // Owner of a vector by search over the reference table. Ranges of valid
  // functions are kept apart, so at most one matches.
  function automatic int model_owner(input int v);
    int owner = -1;
    for (int f = 0; f < NumFn; f++) begin
      if (model[f].valid && v >= model[f].vec_base && v < model[f].vec_base + model[f].vec_count)
        owner = f;
    end
    return owner;
  endfunction

  function automatic void compare_all(input string when);
    int owner;
    for (int f = 0; f < NumFn; f++) begin
      check(fn_map[f].valid == model[f].valid, $sformatf("%s: valid of function %0d", when, f));
      if (model[f].valid) begin
        check(
            int'(fn_map[f].io_q_base) == model[f].io_base
              && int'(fn_map[f].io_q_count) == model[f].io_count
              && int'(fn_map[f].vec_base) == model[f].vec_base
              && int'(fn_map[f].vec_count) == model[f].vec_count
              && int'(fn_map[f].tag_quota) == model[f].quota,
            $sformatf("%s: entry of function %0d is %p", when, f, fn_map[f]));
      end
    end
    for (int v = 0; v < NumVec; v++) begin
      owner = model_owner(v);
      if (owner < 0) begin
        check(!vec_owner[v].valid, $sformatf(
              "%s: vector %0d has owner %0d", when, v, vec_owner[v].fn));
      end else begin
        check(vec_owner[v].valid && int'(vec_owner[v].fn) == owner, $sformatf(
              "%s: vector %0d owner %p, expected %0d", when, v, vec_owner[v], owner));
      end
    end
  endfunction

  // A valid message whose queue or vector range meets that of another valid
  // function is a fault. Empty ranges meet nothing.
  function automatic bit model_overlap(input int f, input bit valid, input int io_base,
                                       input int io_count, input int vec_base, input int vec_count);
    if (!valid) return 1'b0;
    for (int g = 0; g < NumFn; g++) begin
      if (g == f || !model[g].valid) continue;
      if (io_count > 0 && model[g].io_count > 0 && io_base < model[g].io_base + model[g].io_count
          && model[g].io_base < io_base + io_count) begin
        return 1'b1;
      end
      if (vec_count > 0 && model[g].vec_count > 0
          && vec_base < model[g].vec_base + model[g].vec_count
          && model[g].vec_base < vec_base + vec_count) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic send(input int f, input bit valid, input int io_base, input int io_count,
                      input int vec_base, input int vec_count, input int quota);
    fn_cfg_valid <= 1'b1;
    fn_cfg_fn <= FnW'(f);
    fn_cfg <= '0;
    fn_cfg.valid <= valid;
    fn_cfg.io_q_base <= QidW'(io_base);
    fn_cfg.io_q_count <= QidW'(io_count);
    fn_cfg.vec_base <= VecW'(vec_base);
    fn_cfg.vec_count <= VecW'(vec_count);
    fn_cfg.tag_quota <= (TagW + 1)'(quota);
    fn_cfg.rsvd <= '1;
    @(posedge clk);
    fn_cfg_valid <= 1'b0;
    if (model_overlap(f, valid, io_base, io_count, vec_base, vec_count)) faults_expected++;
    else model[f] = '{valid, io_base, io_count, vec_base, vec_count, quota};
  endtask

  task automatic settle();
    repeat (3) @(posedge clk);
  endtask

  // Numbering functions against their definitions
  task automatic check_numbering(input int f, input tnv_be_fn_t entry);
    int expected_q;
    for (int y = 0; y <= 70; y++) begin
      check(fn_io_q_owned(entry, 16'(y)) == (entry.valid && y >= 1 && y <= int'(entry.io_q_count)),
            $sformatf("function %0d queue %0d ownership", f, y));
      expected_q = (y == 0) ? f : NumFn + int'(entry.io_q_base) + y - 1;
      check(int'(fn_global_q(NumFn, entry, FnW'(f), 16'(y))) == expected_q, $sformatf(
            "function %0d queue %0d is expected_q %0d",
            f,
            y,
            fn_global_q(
                NumFn, entry, FnW'(f), 16'(y)
            )
            ));
      if (y == 0 || fn_io_q_owned(entry, 16'(y))) begin
        check(int'(fn_local_q(NumFn, entry, QidW'(expected_q))) == y, $sformatf(
              "function %0d expected_q queue %0d back to %0d", f, expected_q, y));
      end
    end
    for (int v = 0; v <= 600; v += 7) begin
      check(fn_vec_owned(entry, 16'(v)) == (entry.valid && v < int'(entry.vec_count)), $sformatf(
            "function %0d vector %0d ownership", f, v));
      check(int'(fn_global_vec(entry, 16'(v))) == (int'(entry.vec_base) + v) % 1024, $sformatf(
            "function %0d vector %0d pool entry", f, v));
    end
  endtask

  // Random layout with ranges kept apart, in the order firmware would give
  // them, and now and then a message that overlaps another function's ranges
  task automatic random_round(input int round);
    int f;
    int io_base;
    int io_count;
    int vec_base;
    int vec_count;
    bit valid;
    bit busy;
    bit clash;
    f = $urandom_range(NumFn - 1);
    clash = ($urandom_range(7) == 0);
    valid = ($urandom_range(4) != 0);
    io_count = $urandom_range(64);
    vec_count = $urandom_range(1, 65);

    // Free room for the ranges of f, its own old ranges counting as free
    io_base = 0;
    vec_base = 0;
    for (int tries = 0; tries < 50; tries++) begin
      io_base = $urandom_range(IoPool - io_count);
      vec_base = $urandom_range(NumVec - vec_count);
      busy = model_overlap(f, 1'b1, io_base, io_count, vec_base, vec_count);
      if (busy == clash) break;
      if (tries == 49) valid = clash;
    end
    send(f, valid, io_base, io_count, vec_base, vec_count, $urandom_range(1, 1024));
    settle();
    compare_all($sformatf("round %0d", round));
  endtask

  initial begin
    int failed_at_start;
    int faults_before;

    cycle = 0;
    checks_failed = 0;
    tests_passed = 0;
    tests_failed = 0;
    faults_seen = 0;
    faults_expected = 0;
    rst_n = 1'b0;
    fn_cfg_valid = 1'b0;
    fn_cfg_fn = '0;
    fn_cfg = '0;
    for (int f = 0; f < NumFn; f++) fn_ctl[f] = '0;
    fn_stop = '0;
    model_reset();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Reset table
    failed_at_start = checks_failed;
    compare_all("reset");
    check(fn_map[0].tag_quota == 11'd1024, "function 0 holds every tag");
    finish_test("reset_table", failed_at_start);

    // Numbering of the reset entry is the identity of the client build
    failed_at_start = checks_failed;
    check_numbering(0, fn_reset_entry(TNV_CLIENT, 0));
    for (int y = 1; y <= 64; y++) begin
      check(fn_global_q(1, fn_reset_entry(TNV_CLIENT, 0), '0, 16'(y)) == QidW'(y), $sformatf(
            "client queue %0d", y));
    end
    check(fn_reset_entry(TNV_CLIENT, 0).tag_quota == 11'd256, "client tag quota");
    check(fn_reset_entry(TNV_CLIENT, 0).vec_count == 10'd65, "client vectors");
    check(!fn_vec_owned(fn_reset_entry(TNV_CLIENT, 0), 16'd65), "client vector 65 not owned");
    finish_test("client_identity", failed_at_start);

    // Two functions with their own ranges, and numbering through them
    failed_at_start = checks_failed;
    send(1, 1'b1, 64, 16, 65, 17, 128);
    send(2, 1'b1, 80, 8, 82, 9, 64);
    settle();
    compare_all("two functions");
    check_numbering(1, fn_map[1]);
    check_numbering(2, fn_map[2]);
    check(fn_global_q(NumFn, fn_map[1], 5'd1, 16'd1) == QidW'(96), "function 1 queue 1");
    check(fn_global_q(NumFn, fn_map[2], 5'd2, 16'd8) == QidW'(119), "function 2 queue 8");
    check(!fn_io_q_owned(fn_map[2], 16'd9), "function 2 queue 9 not owned");
    check(fn_global_vec(fn_map[2], 16'd0) == VecW'(82), "function 2 vector 0");
    check(fn_map[1].rsvd == '0, "reserved bits dropped");
    finish_test("two_functions", failed_at_start);

    // A message whose ranges meet another valid function's is a fault and
    // changes nothing. Ranges that only touch, and a function made not valid
    // whatever its ranges, are taken.
    failed_at_start = checks_failed;
    faults_before   = faults_seen;
    send(1, 1'b1, 84, 4, 200, 4, 8);
    settle();
    check(faults_seen == faults_before + 1, "queues of function 2 claimed");
    send(3, 1'b1, 300, 4, 60, 8, 8);
    settle();
    check(faults_seen == faults_before + 2, "vectors of function 0 claimed");
    compare_all("overlap");
    send(3, 1'b1, 88, 4, 91, 4, 8);
    send(4, 1'b0, 0, 64, 0, 65, 8);
    settle();
    check(faults_seen == faults_before + 2, "touching ranges and a function made not valid");
    compare_all("touching");
    finish_test("overlap_fault", failed_at_start);

    // The second of two messages in a row meets the ranges of the first
    failed_at_start = checks_failed;
    faults_before   = faults_seen;
    fn_cfg_valid <= 1'b1;
    fn_cfg_fn <= 5'd5;
    fn_cfg <= '0;
    fn_cfg.valid <= 1'b1;
    fn_cfg.io_q_base <= 10'd120;
    fn_cfg.io_q_count <= 10'd2;
    fn_cfg.vec_base <= 10'd120;
    fn_cfg.vec_count <= 10'd2;
    @(posedge clk);
    fn_cfg_fn <= 5'd6;
    fn_cfg.io_q_base <= 10'd121;
    fn_cfg.vec_base <= 10'd130;
    @(posedge clk);
    fn_cfg_valid <= 1'b0;
    model[5] = '{1, 120, 2, 120, 2, 0};
    faults_expected++;
    settle();
    check(faults_seen == faults_before + 1, "second message of a row is a fault");
    compare_all("overlap in a row");
    finish_test("overlap_in_a_row", failed_at_start);

    // Shrinking a range releases the vectors left out
    failed_at_start = checks_failed;
    send(1, 1'b1, 64, 4, 65, 5, 128);
    settle();
    compare_all("shrink");
    check(!vec_owner[70].valid && vec_owner[69].valid, "vectors 70 to 81 released");
    finish_test("shrink", failed_at_start);

    // A function made not valid owns nothing
    failed_at_start = checks_failed;
    send(2, 1'b0, 80, 8, 82, 9, 64);
    settle();
    compare_all("not valid");
    check(!fn_map[2].valid && !vec_owner[82].valid, "function 2 gone");
    finish_test("not_valid", failed_at_start);

    // Back to back messages
    failed_at_start = checks_failed;
    fn_cfg_valid <= 1'b1;
    fn_cfg_fn <= 5'd3;
    fn_cfg <= '0;
    fn_cfg.valid <= 1'b1;
    fn_cfg.vec_base <= 10'd100;
    fn_cfg.vec_count <= 10'd3;
    fn_cfg.io_q_count <= 10'd2;
    fn_cfg.io_q_base <= 10'd100;
    @(posedge clk);
    fn_cfg_fn <= 5'd4;
    fn_cfg.vec_base <= 10'd103;
    fn_cfg.io_q_base <= 10'd102;
    @(posedge clk);
    fn_cfg_valid <= 1'b0;
    model[3] = '{1, 100, 2, 100, 3, 0};
    model[4] = '{1, 102, 2, 103, 3, 0};
    settle();
    compare_all("back to back");
    finish_test("back_to_back", failed_at_start);

    // Function 0 moves and the last vector of the pool is used
    failed_at_start = checks_failed;
    send(0, 1'b1, 500, 12, 540, 4, 512);
    settle();
    compare_all("function 0 moved");
    check(vec_owner[543].valid && vec_owner[543].fn == '0 && !vec_owner[0].valid,
          "function 0 at the end of the pool");
    finish_test("last_vectors", failed_at_start);

    // Messages to other functions leave the entries of ready functions alone
    failed_at_start = checks_failed;
    faults_before   = faults_seen;
    foreach (ready_fns[i]) begin
      fn_ctl[ready_fns[i]].en  <= 1'b1;
      fn_ctl[ready_fns[i]].rdy <= 1'b1;
    end
    repeat (2) @(posedge clk);
    fn_cfg_valid <= 1'b1;
    fn_cfg_fn <= 5'd6;
    fn_cfg <= '0;
    fn_cfg.valid <= 1'b1;
    fn_cfg.io_q_base <= 10'd200;
    fn_cfg.io_q_count <= 10'd8;
    fn_cfg.vec_base <= 10'd200;
    fn_cfg.vec_count <= 10'd9;
    fn_cfg.tag_quota <= 11'd32;
    @(posedge clk);
    fn_cfg_fn <= 5'd7;
    fn_cfg.io_q_base <= 10'd208;
    fn_cfg.vec_base <= 10'd209;
    @(posedge clk);
    fn_cfg_valid <= 1'b0;
    model[6] = '{1, 200, 8, 200, 9, 32};
    model[7] = '{1, 208, 8, 209, 9, 32};
    send(8, 1'b1, 100, 4, 300, 4, 16);
    settle();
    check(faults_seen == faults_before + 1, "message over the queues of ready function 3");
    compare_all("ready functions");
    foreach (ready_fns[i]) begin
      fn_ctl[ready_fns[i]].en  <= 1'b0;
      fn_ctl[ready_fns[i]].rdy <= 1'b0;
    end
    @(posedge clk);
    finish_test("ready_untouched", failed_at_start);

    // A function in a reset or FLR keeps its entry, and the message is a
    // fault. The same message is taken once the stop is over.
    failed_at_start = checks_failed;
    faults_before   = faults_seen;
    fn_stop[9] <= 1'b1;
    @(posedge clk);
    fn_cfg_valid <= 1'b1;
    fn_cfg_fn <= 5'd9;
    fn_cfg <= '0;
    fn_cfg.valid <= 1'b1;
    fn_cfg.io_q_base <= 10'd400;
    fn_cfg.io_q_count <= 10'd4;
    fn_cfg.vec_base <= 10'd400;
    fn_cfg.vec_count <= 10'd5;
    fn_cfg.tag_quota <= 11'd16;
    @(posedge clk);
    fn_cfg_valid <= 1'b0;
    faults_expected++;
    settle();
    check(faults_seen == faults_before + 1, "message for a stopped function is a fault");
    compare_all("stopped function");
    fn_stop[9] <= 1'b0;
    @(posedge clk);
    send(9, 1'b1, 400, 4, 400, 5, 16);
    settle();
    check(faults_seen == faults_before + 1, "message after the stop is taken");
    compare_all("after the stop");
    finish_test("stopped_refused", failed_at_start);

    // Random layouts
    failed_at_start = checks_failed;
    faults_before   = faults_seen;
    for (int r = 0; r < RandomRounds; r++) random_round(r);
    $display("tb_fn: %0d of %0d random messages were faults", faults_seen - faults_before,
             RandomRounds);
    check(faults_seen > faults_before, "random rounds sent overlapping messages");
    finish_test("random_layouts", failed_at_start);

    // Reset brings the reset table back
    failed_at_start = checks_failed;
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    model_reset();
    compare_all("second reset");
    finish_test("second_reset", failed_at_start);

    $display("tb_fn: %0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0 || checks_failed != 0) $fatal(1, "tb_fn: failures");
    $finish;
  end

endmodule
