// Read beats of an unaligned load stream

// Each load of the stream starts in the last beat of the one before, and no store is
// in flight, so the kept beat must serve it: every 32-byte beat is read exactly once.
task automatic t_kept_stream();
  int loads = 24;
  longint unsigned first = REGION_A + 4;
  int reads = 0;
  int repeats = 0;
  int expected;
  int seen[longint unsigned];
  begin_test("kept_beat_stream", 22);
  for (int i = 0; i < loads; i++)
    prog.push_back(op(0, 2, 8 * (i % 3) + 8, first + 512 * i, 128));
  expected = int'(((first + 512 * loads - 1) >> 5) - (first >> 5) + 1);
  fork
    run_prog(100000);
    while (prog_idx < prog.size() || ops_completed != ops_issued) begin
      @(posedge clk);
      if (axi_arvalid && axi_arready) begin
        for (int b = 0; b <= int'(axi_arlen); b++) begin
          longint unsigned beat = (longint'(axi_araddr) >> 5) + b;
          if (seen.exists(beat)) repeats++;
          seen[beat] = 1;
          reads++;
        end
      end
    end
  join
  if (reads != expected || repeats != 0)
    fail($sformatf("%0d beats read for %0d distinct beats, %0d read again", reads, expected,
                   repeats));
  end_test();
endtask
