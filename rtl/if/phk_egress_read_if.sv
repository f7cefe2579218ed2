interface phk_egress_read_if;
  import phk_pkg::*;

  // store read, with the data one cycle after valid
  logic                        valid;
  logic                        last;
  logic                        error;
  logic          [ NODE_W-1:0] src;
  logic          [CLASS_W-1:0] cls;
  payload_code_t               data;

  // output stage state
  logic                        room;
  logic                        discard;
  logic                        store_idle;

  modport tx(
      output valid,
      output last,
      output error,
      output src,
      output cls,
      input room,
      input discard
  );

  modport rx(
      input valid,
      input last,
      input error,
      input src,
      input cls,
      input data,
      input store_idle,
      output room,
      output discard
  );
endinterface
