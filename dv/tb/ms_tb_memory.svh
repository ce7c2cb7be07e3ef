// ============================================================================
// ms_tb_memory.svh : sparse byte memory behind the AXI slave
// ============================================================================

// One beat written by the block into a watched area (completion records)
class ms_tb_beat;
  longint unsigned         addr;
  bit              [255:0] data;
  bit              [ 31:0] strb;
  bit              [  1:0] resp;
  longint unsigned         cycle;
endclass

class ms_tb_memory;
  byte unsigned         data[longint unsigned];
  bit                   written[longint unsigned];
  int unsigned          read_error[longint unsigned];
  int unsigned          write_error[longint unsigned];
  int unsigned          read_delay[longint unsigned];
  bit                   read_gate[longint unsigned];
  bit                   response_gate[longint unsigned];
  bit                   data_gate[longint unsigned];
  longint unsigned      read_seen[longint unsigned];
  longint unsigned      error_seen[longint unsigned];

  // Beats answered with EXOKAY, and the first cycle each one went out
  bit                   exokay[longint unsigned];
  longint unsigned      exokay_seen[longint unsigned];

  // Write bursts that got an error response, in response order
  longint unsigned      werr_addr                     [$];
  int                   werr_beats                    [$];
  int unsigned          werr_resp                     [$];

  // Symbol runs grouped by tile, for the reverse run order and the record of
  // when each run landed
  int                   run_group[longint unsigned];
  int                   run_symbol[longint unsigned];
  int                   group_beats[int];
  int                   run_beats[int][int];

  longint unsigned      watch_base                    [$];
  longint unsigned      watch_size                    [$];
  mailbox #(ms_tb_beat) watched;

  longint unsigned      write_beats;
  longint unsigned      read_beats;

  function new();
    watched     = new();
    write_beats = 0;
    read_beats  = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Bytes never written read as a hash of their address, so a result that
  // depends on bytes outside a run differs from the model.
  // --------------------------------------------------------------------------
  static function byte unsigned filler(longint unsigned addr);
    longint unsigned mixed;
    mixed = (addr ^ (addr >> 17)) * 64'h9E3779B97F4A7C15;
    return byte'(mixed >> 37);
  endfunction

  function byte unsigned peek(longint unsigned addr);
    if (data.exists(addr)) begin
      return data[addr];
    end
    return filler(addr);
  endfunction

  function void poke(longint unsigned addr, byte unsigned value);
    data[addr] = value;
  endfunction

  function void poke_word(longint unsigned addr, bit [31:0] value);
    for (int i = 0; i < 4; i++) begin
      data[addr+i] = value[8*i+:8];
    end
  endfunction

  function bit [31:0] peek_word(longint unsigned addr);
    bit [31:0] value;
    for (int i = 0; i < 4; i++) begin
      value[8*i+:8] = peek(addr + i);
    end
    return value;
  endfunction

  function bit [255:0] peek_beat(longint unsigned addr);
    bit [255:0] value;
    for (int i = 0; i < 32; i++) begin
      value[8*i+:8] = peek(addr + i);
    end
    return value;
  endfunction

  // --------------------------------------------------------------------------
  // Block side
  // --------------------------------------------------------------------------
  function bit [255:0] read_beat(longint unsigned addr, longint unsigned cycle);
    read_beats++;
    return peek_beat(addr);
  endfunction

  // First cycle in which a read of the beat was accepted
  function void note_read(longint unsigned addr, longint unsigned cycle);
    if (!read_seen.exists(addr)) begin
      read_seen[addr] = cycle;
    end
  endfunction

  // First cycle in which an error response was returned for the beat
  function void note_error_return(longint unsigned addr, longint unsigned cycle);
    if (!error_seen.exists(addr)) begin
      error_seen[addr] = cycle;
    end
  endfunction

  function void write_beat(longint unsigned addr, bit [255:0] value, bit [31:0] strb,
                           bit [1:0] resp, longint unsigned cycle);
    ms_tb_beat beat;
    write_beats++;
    if (resp == 2'b00) begin
      for (int i = 0; i < 32; i++) begin
        if (strb[i]) begin
          data[addr+i]    = value[8*i+:8];
          written[addr+i] = 1'b1;
        end
      end
    end
    if (is_watched(addr)) begin
      beat       = new();
      beat.addr  = addr;
      beat.data  = value;
      beat.strb  = strb;
      beat.resp  = resp;
      beat.cycle = cycle;
      void'(watched.try_put(beat));
    end
  endfunction

  function void note_write_error(longint unsigned addr, int beats, int unsigned resp);
    werr_addr.push_back(addr);
    werr_beats.push_back(beats);
    werr_resp.push_back(resp);
  endfunction

  // Index of the logged write error burst that holds a beat, or -1
  function int write_error_burst(longint unsigned beat);
    foreach (werr_addr[i]) begin
      if (beat >= werr_addr[i] && beat < werr_addr[i] + 32 * longint'(werr_beats[i])) return i;
    end
    return -1;
  endfunction

  function int unsigned read_response(longint unsigned addr);
    return read_error.exists(addr) ? read_error[addr] : 0;
  endfunction

  function int unsigned write_response(longint unsigned addr);
    return write_error.exists(addr) ? write_error[addr] : 0;
  endfunction

  // EXOKAY is sent only where no error is injected, and the data moves as
  // with OKAY, because the block never asks for an exclusive access
  function bit exokay_response(longint unsigned addr);
    return exokay.exists(addr) && read_response(addr) == 0;
  endfunction

  function void note_exokay(longint unsigned addr, longint unsigned cycle);
    if (exokay.exists(addr) && !exokay_seen.exists(addr)) exokay_seen[addr] = cycle;
  endfunction

  function int unsigned extra_delay(longint unsigned addr);
    return read_delay.exists(addr) ? read_delay[addr] : 0;
  endfunction

  // A read burst that holds a gated beat waits until the test removes the
  // gate. A write burst whose address is gated waits for its response, or
  // with a data gate for WREADY, in the same way.
  function bit read_gated(longint unsigned addr);
    return read_gate.exists(addr);
  endfunction

  function bit response_gated(longint unsigned addr);
    return response_gate.exists(addr);
  endfunction

  function bit data_gated(longint unsigned addr);
    return data_gate.exists(addr);
  endfunction

  // --------------------------------------------------------------------------
  // Runs of a group. A beat belongs to one run only, so runs that share a
  // beat cannot be grouped.
  // --------------------------------------------------------------------------
  function void add_run(int group, int symbol, longint unsigned first, longint unsigned bytes);
    longint unsigned beat;
    if (!group_beats.exists(group)) group_beats[group] = 0;
    for (beat = first & ~longint'(31); beat < first + bytes; beat += 32) begin
      tb_check(!run_group.exists(beat), $sformatf(
               "run %0d of group %0d shares beat %010h with another run", symbol, group, beat));
      run_group[beat]  = group;
      run_symbol[beat] = symbol;
      group_beats[group]++;
      if (!(run_beats.exists(group) && run_beats[group].exists(symbol))) begin
        run_beats[group][symbol] = 0;
      end
      run_beats[group][symbol]++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Watched areas
  // --------------------------------------------------------------------------
  function void watch(longint unsigned base, longint unsigned size);
    watch_base.push_back(base);
    watch_size.push_back(size);
  endfunction

  function void unwatch_all();
    watch_base.delete();
    watch_size.delete();
  endfunction

  function bit is_watched(longint unsigned addr);
    foreach (watch_base[i]) begin
      if (addr >= watch_base[i] && addr < watch_base[i] + watch_size[i]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Image file: beat address, byte mask and 32 bytes, byte 0 least significant
  // --------------------------------------------------------------------------
  function int load(string path, bit to_model);
    int                      fd;
    int                      count;
    string                   line;
    longint unsigned         addr;
    bit              [ 31:0] mask;
    bit              [255:0] value;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      return -1;
    end
    count = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "%h %h %h", addr, mask, value) != 3) begin
        continue;
      end
      for (int i = 0; i < 32; i++) begin
        if (mask[i]) begin
          data[addr+i] = value[8*i+:8];
          if (to_model) begin
            ms_model_mem_write(addr + i, int'(value[8*i+:8]));
          end
        end
      end
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

endclass
