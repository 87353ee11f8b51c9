// BUILD
typedef struct {
  int num_ranks;
  bit per_bit_deskew;
  bit inband_tracking;
} build_t;

// CHECK COUNTERS
class tb_log;
  static int unsigned errors;
  static int unsigned checks;
  static int unsigned max_errors_shown = 40;

  static function void check(bit ok, string message);
    checks++;
    if (!ok) error(message);
  endfunction

  static function void error(string message);
    errors++;
    if (errors <= max_errors_shown) $display("[%0t] ERROR %s", $time, message);
    if (errors == max_errors_shown) $display("[%0t] further errors are counted only", $time);
  endfunction

  static function void info(string message);
    $display("[%0t] %s", $time, message);
  endfunction
endclass

// RANDOM HELPERS
function automatic int rand_range(int low, int high);
  if (high <= low) return low;
  return low + int'($urandom_range(0, high - low));
endfunction

function automatic int abs_int(int value);
  return (value < 0) ? -value : value;
endfunction

function automatic int min_int(int a, int b);
  return (a < b) ? a : b;
endfunction

function automatic int max_int(int a, int b);
  return (a > b) ? a : b;
endfunction

function automatic int clamp_int(int value, int low, int high);
  return (value < low) ? low : ((value > high) ? high : value);
endfunction

// Floor division for possibly negative sums
function automatic int floor_half(int value);
  return (value >= 0) ? value / 2 : -((-value + 1) / 2);
endfunction

function automatic int floor_div(int value, int divisor);
  return (value >= 0) ? value / divisor : -((-value + divisor - 1) / divisor);
endfunction
