module phk_egress_landing
  import phk_pkg::*;
  import phk_egress_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
           phk_link_if.rx                         from_router,
           phk_egress_heads_if.landing            heads,
    input  logic                                  pop_valid,
    input  logic                       [VC_W-1:0] pop_vc,
    output payload_code_t                         arrival_payload,
    output payload_code_t                         popped_payload,
    output logic                                  ecc_corrected,
    output logic                                  ecc_uncorrected,
    output logic                                  hdr_repaired,
    output logic                                  ram_corrected,
    output logic                                  ram_uncorrected,
    output logic                                  ram_repaired,
    output logic                       [VC_W-1:0] ram_vc,
    output logic                                  payload_corrected,
    output logic                                  payload_uncorrected,
    output logic                       [VC_W-1:0] payload_vc
);

  localparam int unsigned RAM_W = $bits(landing_word_t);
  localparam int unsigned BUFFER_SLOTS = NUM_VCS * VC_DEPTH;

  ctrl_t ctrl;
  header_t hdr;
  landing_entry_t arrival;
  payload_code_t payload_fixed;
  logic ctrl_corrected;
  logic ctrl_repaired;
  logic ctrl_failed;
  logic hdr_corrected;
  logic hdr_repaired_raw;
  logic hdr_failed;
  logic payload_single;
  logic payload_double;
  ctrl_code_t ctrl_fixed_unused;
  logic ctrl_any_unused;
  logic hdr_any_unused;
  header_code_t hdr_fixed;
  ctrl_code_t ctrl_code;
  landing_word_t ram_word;
  landing_word_t ram_read_word;
  ctrl_t ram_ctrl;
  header_t ram_hdr;
  ctrl_code_t ram_ctrl_fixed_unused;
  header_code_t ram_hdr_fixed_unused;
  logic ram_ctrl_any_unused;
  logic ram_hdr_any_unused;
  logic ram_ctrl_corrected;
  logic ram_ctrl_repaired;
  logic ram_ctrl_failed;
  logic ram_hdr_corrected;
  logic ram_hdr_repaired_raw;
  logic ram_hdr_failed;
  logic [PAYLOAD_W-1:0] popped_data_unused;
  payload_code_t popped_raw;
  payload_code_t popped_fixed;
  payload_code_t popped_recoded;
  logic popped_single;
  logic popped_double;
  logic popped_poison_q;
  logic [PAYLOAD_W-1:0] payload_data_unused;
  logic is_head;

  logic [NUM_VCS-1:0][SLOT_W-1:0] ram_write_q;
  logic [NUM_VCS-1:0][SLOT_W-1:0] ram_read_q;
  logic [NUM_VCS-1:0][SLOT_W:0] ram_count_q;
  logic [NUM_VCS-1:0][2:0] front_count_q;
  landing_entry_t front_first_q[NUM_VCS];
  landing_entry_t front_second_q[NUM_VCS];
  landing_entry_t front_third_q[NUM_VCS];
  landing_entry_t front_fourth_q[NUM_VCS];
  logic read_valid_q;
  logic [VC_W-1:0] read_vc_q;
  logic [NUM_VCS-1:0][SLOT_W-1:0] payload_write_q;
  logic [NUM_VCS-1:0][SLOT_W-1:0] payload_read_q;
  logic popped_q;
  logic [VC_W-1:0] popped_vc_q;

  logic [NUM_VCS-1:0] arrive;
  logic [NUM_VCS-1:0] direct;
  logic [NUM_VCS-1:0] pop;
  logic [NUM_VCS-1:0] returning;
  logic [NUM_VCS-1:0] refill_request;
  logic [NUM_VCS-1:0] refill_grant;
  logic [NUM_VCS-1:0] vc_empty;
  logic ram_write;
  logic [LANDING_ADDR_W-1:0] ram_write_addr;
  logic ram_read;
  logic [VC_W-1:0] refill_vc;
  logic [RAM_W-1:0] ram_read_data;
  landing_entry_t ram_entry;

  // arrival correction
  phk_dual_select #(
      .DATA_BITS(CTRL_W)
  ) u_ctrl_select (
      .code_a       (from_router.flit.ctrl_a),
      .code_b       (from_router.flit.ctrl_b),
      .data         (ctrl),
      .code_fixed   (ctrl_fixed_unused),
      .corrected    (ctrl_corrected),
      .corrected_any(ctrl_any_unused),
      .repaired     (ctrl_repaired),
      .failed       (ctrl_failed)
  );

  phk_dual_select #(
      .DATA_BITS(HEADER_W)
  ) u_header_select (
      .code_a       (from_router.flit.hdr_a),
      .code_b       (from_router.flit.hdr_b),
      .data         (hdr),
      .code_fixed   (hdr_fixed),
      .corrected    (hdr_corrected),
      .corrected_any(hdr_any_unused),
      .repaired     (hdr_repaired_raw),
      .failed       (hdr_failed)
  );

  phk_secded_dec #(
      .DATA_BITS(PAYLOAD_W)
  ) u_payload_dec (
      .code      (from_router.flit.payload),
      .data      (payload_data_unused),
      .code_fixed(payload_fixed),
      .single_err(payload_single),
      .double_err(payload_double)
  );

  assign is_head = ctrl.ftype[0];

  // a double error in the payload poisons the flit, so the packet leaves with its error flag
  always_comb begin
    arrival = '0;
    arrival.ctrl = ctrl;
    arrival.ctrl.poison = ctrl.poison || payload_double;
    if (is_head) begin
      arrival.hdr   = hdr;
      arrival.pages = pages_for(hdr.len);
    end
  end

  assign heads.arrival = arrival;
  assign heads.arrival_vc = from_router.vc;
  assign arrival_payload = payload_fixed;

  // The landing buffer keeps two coded copies of the control and header fields, like the
  // router buffers, so a double error in one copy of a buffered head is still repaired.
  phk_secded_enc #(
      .DATA_BITS(CTRL_W)
  ) u_ctrl_enc (
      .data(arrival.ctrl),
      .code(ctrl_code)
  );

  always_comb begin
    ram_word.ctrl_a = ctrl_code;
    ram_word.ctrl_b = ctrl_code;
    ram_word.hdr_a  = is_head ? hdr_fixed : '0;
    ram_word.hdr_b  = is_head ? hdr_fixed : '0;
  end

  assign ecc_corrected = from_router.valid &&
      (payload_single || ctrl_corrected || (is_head && hdr_corrected));
  // a poisoned flit was counted where its payload error was first found
  assign ecc_uncorrected = from_router.valid &&
      ((payload_double && !ctrl.poison) || ctrl_failed || (is_head && hdr_failed));
  assign hdr_repaired = from_router.valid && (ctrl_repaired || (is_head && hdr_repaired_raw));

  // per vc flow
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      arrive[v] = from_router.valid && (from_router.vc == VC_W'(v));
      pop[v] = pop_valid && (pop_vc == VC_W'(v));
      returning[v] = read_valid_q && (read_vc_q == VC_W'(v));
      vc_empty[v] = (ram_count_q[v] == '0) && !returning[v] && (front_count_q[v] == '0);
      direct[v] = arrive[v] && (ram_count_q[v] == '0) && !returning[v] &&
          (front_count_q[v] != 3'd4);
      refill_request[v] = (ram_count_q[v] != '0) &&
          ((front_count_q[v] + 3'(returning[v]) - 3'(pop[v])) <= 3'd3);
      heads.front_valid[v] = (front_count_q[v] != '0);
      heads.front[v] = front_first_q[v];
      heads.second_valid[v] = (front_count_q[v] >= 3'd2);
      heads.second[v] = front_second_q[v];
      heads.third_valid[v] = (front_count_q[v] >= 3'd3);
      heads.third[v] = front_third_q[v];
    end
  end

  assign heads.arrival_head = from_router.valid && is_head && vc_empty[from_router.vc];

  phk_rr_arb #(
      .N(NUM_VCS)
  ) u_refill_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (refill_request),
      .update(1'b1),
      .grant (refill_grant)
  );

  always_comb begin
    refill_vc = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (refill_grant[v]) refill_vc = VC_W'(v);
    end
  end

  assign ram_read = |refill_request;
  assign ram_write = from_router.valid && !direct[from_router.vc];
  assign ram_write_addr = {from_router.vc, ram_write_q[from_router.vc]};

  phk_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(BUFFER_SLOTS)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(ram_write_addr),
      .wr_data(ram_word),
      .rd_en  (ram_read),
      .rd_addr({refill_vc, ram_read_q[refill_vc]}),
      .rd_data(ram_read_data)
  );

  assign ram_read_word = ram_read_data;

  // refill correction
  phk_dual_select #(
      .DATA_BITS(CTRL_W)
  ) u_ram_ctrl_select (
      .code_a       (ram_read_word.ctrl_a),
      .code_b       (ram_read_word.ctrl_b),
      .data         (ram_ctrl),
      .code_fixed   (ram_ctrl_fixed_unused),
      .corrected    (ram_ctrl_corrected),
      .corrected_any(ram_ctrl_any_unused),
      .repaired     (ram_ctrl_repaired),
      .failed       (ram_ctrl_failed)
  );

  phk_dual_select #(
      .DATA_BITS(HEADER_W)
  ) u_ram_header_select (
      .code_a       (ram_read_word.hdr_a),
      .code_b       (ram_read_word.hdr_b),
      .data         (ram_hdr),
      .code_fixed   (ram_hdr_fixed_unused),
      .corrected    (ram_hdr_corrected),
      .corrected_any(ram_hdr_any_unused),
      .repaired     (ram_hdr_repaired_raw),
      .failed       (ram_hdr_failed)
  );

  always_comb begin
    ram_entry = '0;
    ram_entry.ctrl = ram_ctrl;
    if (ram_ctrl.ftype[0]) begin
      ram_entry.hdr   = ram_hdr;
      ram_entry.pages = pages_for(ram_hdr.len);
    end
  end

  assign ram_corrected = read_valid_q && (ram_ctrl_corrected || ram_hdr_corrected);
  assign ram_uncorrected = read_valid_q && (ram_ctrl_failed || ram_hdr_failed);
  assign ram_repaired = read_valid_q && (ram_ctrl_repaired || ram_hdr_repaired_raw);
  assign ram_vc = read_vc_q;

  // Payloads of every landed flit, direct or not, wait here until the writer pops the
  // flit, so the front registers hold side fields only. A popped payload is corrected on
  // its way to the store.
  phk_ram_1r1w #(
      .WIDTH(PAYLOAD_CODE_W),
      .DEPTH(BUFFER_SLOTS)
  ) u_payload_ram (
      .clk    (clk),
      .wr_en  (from_router.valid),
      .wr_addr({from_router.vc, payload_write_q[from_router.vc]}),
      .wr_data(payload_fixed),
      .rd_en  (pop_valid),
      .rd_addr({pop_vc, payload_read_q[pop_vc]}),
      .rd_data(popped_raw)
  );

  phk_secded_dec #(
      .DATA_BITS(PAYLOAD_W)
  ) u_popped_dec (
      .code      (popped_raw),
      .data      (popped_data_unused),
      .code_fixed(popped_fixed),
      .single_err(popped_single),
      .double_err(popped_double)
  );

  // A double error goes to the store with check bits recomputed from the bad data, so the
  // store read finds only errors that arise in the store. The writer marks the packet instead.
  phk_secded_enc #(
      .DATA_BITS(PAYLOAD_W)
  ) u_popped_enc (
      .data(popped_raw[PAYLOAD_W-1:0]),
      .code(popped_recoded)
  );

  assign popped_payload = popped_double ? popped_recoded : popped_fixed;

  // a poisoned flit was counted at its arrival or upstream
  assign payload_corrected = popped_q && popped_single;
  assign payload_uncorrected = popped_q && popped_double && !popped_poison_q;
  assign payload_vc = popped_vc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      payload_write_q <= '0;
      payload_read_q <= '0;
      popped_q <= 1'b0;
      popped_vc_q <= '0;
      popped_poison_q <= 1'b0;
    end else begin
      if (from_router.valid) begin
        payload_write_q[from_router.vc] <= payload_write_q[from_router.vc] + 1'b1;
      end
      if (pop_valid) begin
        payload_read_q[pop_vc] <= payload_read_q[pop_vc] + 1'b1;
      end
      popped_q <= pop_valid;
      popped_vc_q <= pop_vc;
      popped_poison_q <= front_first_q[pop_vc].ctrl.poison;
    end
  end

  // buffer pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_write_q <= '0;
      ram_read_q <= '0;
      ram_count_q <= '0;
      front_count_q <= '0;
      read_valid_q <= 1'b0;
      read_vc_q <= '0;
    end else begin
      read_valid_q <= ram_read;
      read_vc_q <= refill_vc;
      for (int v = 0; v < NUM_VCS; v++) begin
        if (arrive[v] && !direct[v]) begin
          ram_write_q[v] <= ram_write_q[v] + 1'b1;
        end
        if (refill_grant[v]) begin
          ram_read_q[v] <= ram_read_q[v] + 1'b1;
        end
        ram_count_q[v] <= ram_count_q[v] + (SLOT_W + 1)'(arrive[v] && !direct[v]) -
            (SLOT_W + 1)'(refill_grant[v]);
        front_count_q[v] <= front_count_q[v] + 3'(direct[v] || returning[v]) - 3'(pop[v]);
      end
    end
  end

  // Four front registers per vc keep the two heads behind a one-flit packet visible while a
  // refill is in flight, because the head decided after a one-flit packet can already be
  // second in its vc. One vc alone then runs at one packet per cycle.
  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VCS; v++) begin
      if (pop[v]) begin
        front_first_q[v]  <= front_second_q[v];
        front_second_q[v] <= front_third_q[v];
        front_third_q[v]  <= front_fourth_q[v];
      end
      if (direct[v] || returning[v]) begin
        case (front_count_q[v] - 3'(pop[v]))
          3'd0: front_first_q[v] <= direct[v] ? arrival : ram_entry;
          3'd1: front_second_q[v] <= direct[v] ? arrival : ram_entry;
          3'd2: front_third_q[v] <= direct[v] ? arrival : ram_entry;
          default: front_fourth_q[v] <= direct[v] ? arrival : ram_entry;
        endcase
      end
    end
  end

  // one credit per flit leaving a buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      from_router.credit_valid <= 1'b0;
      from_router.credit_vc <= '0;
    end else begin
      from_router.credit_valid <= pop_valid;
      from_router.credit_vc <= pop_vc;
    end
  end

endmodule
