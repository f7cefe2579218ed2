interface phk_egress_retire_if;
  import phk_pkg::*;
  import phk_egress_pkg::*;

  // descriptor, region pages and slot returned by a retired packet
  logic                   pool_valid;
  logic     [ POOL_W-1:0] pool_id;
  logic     [ PAGE_W-1:0] region;
  logic                   slot_valid;
  logic     [ NODE_W-1:0] slot_src;

  // release acknowledgement of a reserved packet
  logic                   ack_valid;
  ack_msg_t               ack;
  logic                   ack_room;

  // class held by the slot of the head
  logic     [ NODE_W-1:0] query_src;
  logic     [CLASS_W-1:0] query_cls;

  modport reader(
      output pool_valid,
      output pool_id,
      output region,
      output slot_valid,
      output slot_src,
      output ack_valid,
      output ack,
      input ack_room,
      output query_src,
      input query_cls
  );

  modport decide(
      input pool_valid,
      input pool_id,
      input region,
      input slot_valid,
      input slot_src,
      input ack_valid,
      input ack,
      output ack_room,
      input query_src,
      output query_cls
  );
endinterface
