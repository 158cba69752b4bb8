// Replays a commit log into the reference model, optionally with one injected fault
//
// +HEX=<image> +START=<pc> +LOG=<commit log> [+THREAD=<t>]
// [+MUTATE=value|pc|cause|drop_store|delay_store +AT=<n>] [+EXPECT_FAIL]
// or +HEX=<image> +START=<pc> +HEX2=<image> +START2=<pc>
// or +REGMAP
//
// Run on a Spike log, this checks the model against Spike. With a fault
// injected, it checks that the model reports it. With two images, the model
// runs both as threads 0 and 1 over its one memory, interleaved at random,
// and both must exit with status 0.
module nh_ref_selftest;
  import nh_ref_pkg::*;

  // Two programs sharing memory, each stepped a random number of times in turn
  function automatic void run_pair(string second_hex);
    nh_ref_model ref_model;
    nh_ref_step_t r;
    string first_hex;
    longint unsigned first_pc;
    longint unsigned second_pc;
    int steps;
    if (!$value$plusargs(
            "HEX=%s", first_hex
        ) || !$value$plusargs(
            "START=%h", first_pc
        ) || !$value$plusargs(
            "START2=%h", second_pc
        ))
      $fatal(1, "nh_ref_selftest: +HEX, +START and +START2 are required with +HEX2");
    ref_model = new(2);
    ref_model.load_image(0, first_hex, first_pc);
    ref_model.load_image(1, second_hex, second_pc);
    steps = 0;
    while (!(ref_model.finished[0] && ref_model.finished[1]) && steps < 2000000) begin
      int thread;
      int burst;
      thread = int'($urandom_range(1));
      burst  = int'($urandom_range(1, 40));
      for (int k = 0; k < burst && !ref_model.finished[thread]; k++) begin
        ref_model.step(thread, 0, 0, r);
        ref_model.commits[thread]++;
        if (r.finished) ref_model.finished[thread] = 1;
        steps++;
      end
    end
    // Stores count as performed at commit here
    for (int t = 0; t < 2; t++) ref_model.pending[t].delete();
    ref_model.final_check();
    if (ref_model.errors() != 0)
      $fatal(1, "nh_ref_selftest: FAIL (%0d errors)", ref_model.errors());
    else $display("nh_ref_selftest: PASS %s with %s", first_hex, second_hex);
  endfunction

  // Register accounting on a short commit sequence of one thread with 8 registers per
  // class, clean and with one fault each. The clean run shares P1 between x1 and x2,
  // frees it and P3 in that order, and takes P1 again once the walk's entries are used.
  function automatic int regmap_sequence(string fault);
    nh_ref_regmap regs;
    regs = new(1, 8, 8);
    regs.rebuild(4'b0001, 4'b0000);
    regs.commit(0, 0, 'h100, 0, 1, 1, 0, 0, 0, 0, 0);
    regs.commit(1, 0, 'h104, 0, 2, fault == "move_dst" ? 2 : 1, 0, 1, 1, 1, 1);
    regs.commit(2, 0, 'h108, 0, 1, fault == "double_take" ? 1 : 2, fault == "old_dst" ? 0 : 1, 0,
                0, 0, 0);
    regs.end_cycle();
    regs.commit(0, 0, 'h10c, 0, 3, 3, 0, 0, 0, 0, 0);
    regs.commit(1, 0, 'h110, 0, 2, 4, 1, 0, 0, 0, 0);
    regs.end_cycle();
    regs.commit(0, 0, 'h114, 0, 3, 5, 3, 0, 0, 0, 0);
    regs.end_cycle();
    if (fault == "ahead") regs.commit(0, 0, 'h118, 0, 4, 1, 0, 0, 0, 0, 0);
    else regs.commit(0, 0, 'h118, 0, 4, 6, 0, 0, 0, 0, 0);
    regs.commit(1, 0, 'h11c, 0, 5, 7, 0, 0, 0, 0, 0);
    regs.end_cycle();
    regs.commit(0, 0, 'h120, 0, 6, fault == "leak" ? 3 : 1, 0, 0, 0, 0, 0);
    regs.end_cycle();
    regs.final_check();
    return regs.errors();
  endfunction

  function automatic void run_regmap_cases();
    string faults[6] = '{"", "move_dst", "double_take", "old_dst", "ahead", "leak"};
    int failed;
    failed = 0;
    foreach (faults[k]) begin
      int errors;
      errors = regmap_sequence(faults[k]);
      if ((errors != 0) != (faults[k] != "")) begin
        $display("nh_ref_selftest: register accounting %s gave %0d errors",
                 faults[k] == "" ? "without a fault" : faults[k], errors);
        failed++;
      end
    end
    if (failed != 0) $fatal(1, "nh_ref_selftest: FAIL register accounting");
    $display("nh_ref_selftest: PASS register accounting, clean and 5 faults");
  endfunction

  initial begin
    string log_file;

    if ($test$plusargs("REGMAP")) begin
      run_regmap_cases();
      $finish;
    end else if ($value$plusargs("HEX2=%s", log_file)) begin
      run_pair(log_file);
      $finish;
    end else begin
      replay_log();
      $finish;
    end
  end

  // One thread replayed from its log
  task automatic replay_log();
    nh_ref_model ref_model;
    string hex_file;
    string log_file;
    string mutate;
    string line;
    string kind;
    string dst;
    longint unsigned start_pc;
    longint unsigned pc;
    longint unsigned value;
    longint unsigned addr;
    longint unsigned data;
    longint unsigned held_addr;
    longint unsigned held_data;
    byte unsigned held_mask;
    int held_thread;
    bit holding;
    int thread;
    int cycle;
    int cause;
    byte unsigned mask;
    int areg;
    int at;
    int count;
    int fd;
    int fields;
    int lines;
    bit expect_fail;
    bit mutated;

    if (!$value$plusargs(
            "HEX=%s", hex_file
        ) || !$value$plusargs(
            "LOG=%s", log_file
        ) || !$value$plusargs(
            "START=%h", start_pc
        ))
      $fatal(1, "nh_ref_selftest: +HEX, +START and +LOG are required");
    if (!$value$plusargs("THREAD=%d", thread)) thread = 0;
    if (!$value$plusargs("MUTATE=%s", mutate)) mutate = "";
    if (!$value$plusargs("AT=%d", at)) at = 0;
    expect_fail = $test$plusargs("EXPECT_FAIL");

    ref_model   = new(thread + 1);
    ref_model.load_image(thread, hex_file, start_pc);
    fd = $fopen(log_file, "r");
    if (fd == 0) $fatal(1, "nh_ref_selftest: cannot open %s", log_file);

    count   = 0;
    lines   = 0;
    holding = 0;
    mutated = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      lines++;
      fields = $sscanf(line, "%s %d %d", kind, cycle, thread);
      if (fields != 3) $fatal(1, "nh_ref_selftest: %s line %0d unparsed", log_file, lines);
      ref_model.set_cycle(longint'(cycle));

      // Committed instruction
      if (kind == "C") begin
        if ($sscanf(line, "C %d %d %h %*h %s", cycle, thread, pc, dst) != 4)
          $fatal(1, "nh_ref_selftest: %s line %0d unparsed", log_file, lines);
        if (dst == "-") begin
          areg  = 0;
          value = 0;
        end else if ($sscanf(
                dst, "x%d=%h", areg, value
            ) != 2 && $sscanf(
                dst, "f%d=%h", areg, value
            ) != 2) begin
          $fatal(1, "nh_ref_selftest: %s line %0d: bad destination", log_file, lines);
        end
        if (mutate == "value" && dst != "-" && count++ == at) begin
          value ^= 64'h1;
          mutated = 1;
        end
        if (mutate == "pc" && count++ == at) begin
          pc += 4;
          mutated = 1;
        end
        ref_model.check_commit(thread, pc, dst != "-", dst[0] == "f", areg, value);

        // Trapping instruction
      end else if (kind == "T") begin
        if ($sscanf(line, "T %d %d %h %*h %d", cycle, thread, pc, cause) != 4)
          $fatal(1, "nh_ref_selftest: %s line %0d unparsed", log_file, lines);
        if (mutate == "cause" && count++ == at) begin
          cause ^= 1;
          mutated = 1;
        end
        ref_model.check_trap(thread, pc, cause);

        // Performed store, possibly dropped or held back behind the next one
      end else if (kind == "S") begin
        if ($sscanf(line, "S %d %d %h %h %h", cycle, thread, addr, mask, data) != 5)
          $fatal(1, "nh_ref_selftest: %s line %0d unparsed", log_file, lines);
        if (mutate == "drop_store" && count++ == at) begin
          mutated = 1;
        end else if (mutate == "delay_store" && count++ == at) begin
          held_thread = thread;
          held_addr = addr;
          held_mask = mask;
          held_data = data;
          holding = 1;
          mutated = 1;
        end else begin
          ref_model.store_performed(thread, addr, mask, data);
          if (holding) begin
            ref_model.store_performed(held_thread, held_addr, held_mask, held_data);
            holding = 0;
          end
        end
      end else begin
        $fatal(1, "nh_ref_selftest: %s line %0d: unknown event %s", log_file, lines, kind);
      end
    end
    $fclose(fd);

    if (mutate != "" && !mutated)
      $fatal(1, "nh_ref_selftest: fault %s at %0d never injected", mutate, at);
    ref_model.final_check();
    if ((ref_model.errors() != 0) != expect_fail)
      $fatal(
          1,
          "nh_ref_selftest: FAIL (%0d errors, %s expected)",
          ref_model.errors(),
          expect_fail ? "some" : "none"
      );
    else $display("nh_ref_selftest: PASS %s%s", log_file, mutate == "" ? "" : {" with ", mutate});
  endtask

endmodule
