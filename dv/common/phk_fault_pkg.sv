package phk_fault_pkg;

  // Faults are applied by the behavioural RAM models built with PHK_SIM_FAULTS. A fault
  // flips one or two bits of the next word written into a RAM whose instance path
  // contains where and whose bits [match_lsb +: match_width] equal match_value
  // (match_width 0 matches any word, flip_b -1 flips one bit only).
  import "DPI-C" function int phk_fault_add(input string where, input int match_lsb,
                                            input int match_width, input longint match_value,
                                            input int flip_a, input int flip_b);
  import "DPI-C" function int phk_fault_was_applied(input int slot);
  import "DPI-C" function void phk_fault_clear();

endpackage
