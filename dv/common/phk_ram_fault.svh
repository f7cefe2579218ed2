// included by the behavioural RAM models when PHK_SIM_FAULTS is defined
import "DPI-C" function int phk_fault_pending();
import "DPI-C" function int phk_fault_lookup(input string path, input int slot,
                                             output int match_lsb, output int match_width,
                                             output longint match_value, output int flip_a,
                                             output int flip_b);
import "DPI-C" function void phk_fault_applied(input int slot);

string fault_path;

initial fault_path = $sformatf("%m");

function automatic logic [WIDTH-1:0] with_faults(logic [WIDTH-1:0] data);
  int match_lsb;
  int match_width;
  longint match_value;
  int flip_a;
  int flip_b;
  logic [63:0] field;
  if (phk_fault_pending() == 0) return data;
  for (int slot = 0; slot < 16; slot++) begin
    if (phk_fault_lookup(fault_path, slot, match_lsb, match_width, match_value, flip_a, flip_b) == 0)
      continue;
    field = 64'(data >> match_lsb);
    if (match_width > 0 && match_width < 64) field &= (64'd1 << match_width) - 1;
    if (match_width > 0 && field != 64'(match_value)) continue;
    if (flip_a >= 0 && flip_a < WIDTH) data[flip_a] = !data[flip_a];
    if (flip_b >= 0 && flip_b < WIDTH) data[flip_b] = !data[flip_b];
    phk_fault_applied(slot);
    break;
  end
  return data;
endfunction
