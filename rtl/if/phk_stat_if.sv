interface phk_stat_if;
  import phk_pkg::*;

  stat_inc_t                     inc;
  err_evt_t                      err;
  logic      [NUM_ERR_KINDS-1:0] err_seen;

  modport unit(output inc, output err, output err_seen);

  modport node(input inc, input err, input err_seen);
endinterface
