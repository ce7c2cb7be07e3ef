// ============================================================================
// ms_tb_case.svh : generated case, rings and job list
// ============================================================================

class ms_tb_case;
  bit              ring_used  [MS_RINGS];
  longint unsigned ring_base  [MS_RINGS];
  int              ring_size  [MS_RINGS];
  longint unsigned ring_cmpl  [MS_RINGS];
  int              ring_weight[MS_RINGS];
  ms_tb_job        jobs       [       $];

  // --------------------------------------------------------------------------
  // The generator runs at test time, into the run folder
  // --------------------------------------------------------------------------
  function bit make(string generator, string definition, int seed, string folder);
    string command;
    int    code;
    command = $sformatf("%s %s --seed %0d --out %s", generator, definition, seed, folder);
    $display("case: %s", command);
    code = $system(command);
    if (code != 0) begin
      tb_fail($sformatf("case generator exited with %0d", code));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit load(string folder, ms_tb_memory mem);
    int                     beats;
    int                     fd;
    string                  line;
    string                  kind;
    int                     id;
    int                     ring;
    int                     size;
    int                     weight;
    int                     resp;
    string                  role;
    longint unsigned        base;
    longint unsigned        cmpl;
    longint unsigned        beat;
    longint unsigned        burst;
    bit              [31:0] w      [16];
    ms_tb_job               job;

    beats = mem.load({folder, "/mem.hex"}, 1'b1);
    if (beats < 0) begin
      tb_fail($sformatf("cannot read %s/mem.hex", folder));
      return 1'b0;
    end

    fd = $fopen({folder, "/jobs.txt"}, "r");
    if (fd == 0) begin
      tb_fail($sformatf("cannot read %s/jobs.txt", folder));
      return 1'b0;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "%s", kind) != 1 || kind[0] == "#") continue;
      if (kind == "ring") begin
        if ($sscanf(line, "ring %d %h %d %h %d", ring, base, size, cmpl, weight) != 5) begin
          tb_fail($sformatf("bad ring line: %s", line));
          continue;
        end
        ring_used[ring]   = 1'b1;
        ring_base[ring]   = base;
        ring_size[ring]   = size;
        ring_cmpl[ring]   = cmpl;
        ring_weight[ring] = weight;
      end else if (kind == "job") begin
        if ($sscanf(
                line,
                "job %d %d %s %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                id,
                ring,
                role,
                w[0],
                w[1],
                w[2],
                w[3],
                w[4],
                w[5],
                w[6],
                w[7],
                w[8],
                w[9],
                w[10],
                w[11],
                w[12],
                w[13],
                w[14],
                w[15]
            ) != 19) begin
          tb_fail($sformatf("bad job line: %s", line));
          continue;
        end
        job = new(id, ring, role);
        for (int i = 0; i < 16; i++) job.desc[32*i+:32] = w[i];
        jobs.push_back(job);
      end else if (kind == "joberr") begin
        if ($sscanf(
                line, "joberr %d %h %d %h", id, beat, resp, burst
            ) != 4 || id >= jobs.size()) begin
          tb_fail($sformatf("bad joberr line: %s", line));
          continue;
        end
        jobs[id].err_beat.push_back(beat);
        jobs[id].err_resp.push_back(resp);
        jobs[id].err_burst.push_back(burst);
        mem.read_error[beat] = resp;
      end else if (kind == "wrerr") begin
        if ($sscanf(line, "wrerr %d %h %d", id, beat, resp) != 3 || id >= jobs.size()) begin
          tb_fail($sformatf("bad wrerr line: %s", line));
          continue;
        end
        jobs[id].werr_beat.push_back(beat);
        jobs[id].werr_resp.push_back(resp);
        mem.write_error[beat] = resp;
      end else if (kind != "end") begin
        tb_fail($sformatf("unknown case line: %s", line));
      end
    end
    $fclose(fd);
    $display("case: %0d image beats, %0d jobs", beats, jobs.size());
    return jobs.size() != 0;
  endfunction

endclass
