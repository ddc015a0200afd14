// LOGGING
class bru_log;
  static int    errors = 0;
  static int    warnings = 0;
  static string first_error = "";
  static time first_time = 0;
  static int    verbose = 0;
  static int    max_print = 30;

  static function void error(string msg);
    if (errors == 0) begin
      first_error = msg;
      first_time  = $time;
    end
    errors++;
    if (errors <= max_print) $display("[%0t] ERROR %s", $time, msg);
  endfunction

  static function void warn(string msg);
    warnings++;
    if (warnings <= max_print) $display("[%0t] WARNING %s", $time, msg);
  endfunction

  static function void info(int level, string msg);
    if (level <= verbose) $display("[%0t] %s", $time, msg);
  endfunction

  static function void clear();
    errors = 0;
    warnings = 0;
    first_error = "";
  endfunction
endclass

// RANDOM HELPERS
function automatic int unsigned bru_urange(int unsigned lo, int unsigned hi);
  if (hi <= lo) return lo;
  return lo + ($urandom % (hi - lo + 1));
endfunction

// Chance in parts per million
function automatic bit bru_chance(int unsigned ppm);
  if (ppm == 0) return 0;
  return ($urandom % 1000000) < ppm;
endfunction

// BYTE HELPERS
function automatic void bru_put16(ref bytes_t b, input int at, input bit [15:0] v);
  b[at]   = v[15:8];
  b[at+1] = v[7:0];
endfunction

function automatic void bru_put32(ref bytes_t b, input int at, input bit [31:0] v);
  b[at]   = v[31:24];
  b[at+1] = v[23:16];
  b[at+2] = v[15:8];
  b[at+3] = v[7:0];
endfunction

function automatic void bru_put48(ref bytes_t b, input int at, input bit [47:0] v);
  for (int i = 0; i < 6; i++) b[at+i] = v[47-8*i-:8];
endfunction

function automatic bit [15:0] bru_get16(ref bytes_t b, input int at);
  return {b[at], b[at+1]};
endfunction

function automatic bit [31:0] bru_get32(ref bytes_t b, input int at);
  return {b[at], b[at+1], b[at+2], b[at+3]};
endfunction

function automatic bit [47:0] bru_get48(ref bytes_t b, input int at);
  return {b[at], b[at+1], b[at+2], b[at+3], b[at+4], b[at+5]};
endfunction

function automatic string bru_ip_str(bit [31:0] ip);
  return $sformatf("%0d.%0d.%0d.%0d", ip[31:24], ip[23:16], ip[15:8], ip[7:0]);
endfunction

// Sequence order: a is before b in the 32-bit sequence space
function automatic bit bru_seq_lt(bit [31:0] a, bit [31:0] b);
  bit [31:0] d = b - a;
  return (d != 0) && (d[31] == 0);
endfunction

// CHECKSUMS
// Unfolded 32-bit sum of 16-bit big-endian words, odd byte padded with zero
function automatic bit [31:0] bru_sum16(ref bytes_t b, input int start, input int len,
                                        input bit [31:0] init);
  bit [31:0] s = init;
  int i;
  for (i = 0; i + 1 < len; i += 2) begin
    s += {b[start+i], b[start+i+1]};
    if (s[31]) s = {16'd0, s[15:0]} + {16'd0, s[31:16]};
  end
  if (i < len) s += {b[start+i], 8'd0};
  return s;
endfunction

function automatic bit [15:0] bru_fold(bit [31:0] s);
  while (s[31:16] != 0) s = {16'd0, s[15:0]} + {16'd0, s[31:16]};
  return s[15:0];
endfunction

function automatic bit [15:0] bru_csum(ref bytes_t b, input int start, input int len);
  return ~bru_fold(bru_sum16(b, start, len, 0));
endfunction

// TIME
localparam longint BRU_CLK_PS = 1876;

function automatic longint bru_cycle();
  return $time / BRU_CLK_PS;
endfunction
