class pdl_mc_log;
  static int unsigned     errors = 0;
  static int unsigned     max_shown = 40;
  static longint unsigned cycle = 0;

  static function void error(string text);
    errors++;
    if (errors <= max_shown) $display("[%0d] ERROR %s", cycle, text);
    else if (errors == max_shown + 1) $display("[%0d] ERROR further errors not shown", cycle);
  endfunction

  static function void info(string text);
    $display("[%0d] %s", cycle, text);
  endfunction
endclass
