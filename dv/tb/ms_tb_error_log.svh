// ============================================================================
// ms_tb_error_log.svh : expected error log and its clear by count
// ============================================================================

// Outcome of one ERR_CLEAR write
typedef enum int {
  CLEAR_EMPTIED_ZERO,
  CLEAR_EMPTIED,
  CLEAR_PARTIAL
} ms_tb_clear_e;

class ms_tb_error_log;
  int                     count;
  bit              [15:0] logged_fields;
  longint unsigned        logged_addr;
  bit              [15:0] recent_fields;
  longint unsigned        recent_addr;

  function new();
    empty();
  endfunction

  function void empty();
    count         = 0;
    logged_fields = '0;
    logged_addr   = 0;
  endfunction

  static function bit [15:0] fields(int code, int ring, int slot, int resp);
    bit [15:0] value;
    value      = '0;
    value[2:0] = 3'(code);
    value[5:4] = 2'(ring);
    value[7:6] = 2'(slot);
    value[9:8] = 2'(resp);
    return value;
  endfunction

  // One error counted by the log
  function void error(int code, int ring, int slot, int resp, longint unsigned addr);
    recent_fields = fields(code, ring, slot, resp);
    recent_addr   = addr;
    if (count == 0) begin
      logged_fields = recent_fields;
      logged_addr   = addr;
    end
    if (count < 65535) count++;
  endfunction

  // A clear with the count that software names in bits 31:16
  function ms_tb_clear_e clear(int named);
    if (named == 0) begin
      empty();
      return CLEAR_EMPTIED_ZERO;
    end
    if (named >= count) begin
      empty();
      return CLEAR_EMPTIED;
    end
    count         = count - named;
    logged_fields = recent_fields;
    logged_addr   = recent_addr;
    return CLEAR_PARTIAL;
  endfunction

  function bit [31:0] info();
    return {16'(count), logged_fields};
  endfunction

endclass
