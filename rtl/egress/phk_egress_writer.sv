module phk_egress_writer
  import phk_pkg::*;
  import phk_egress_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
           phk_egress_heads_if.writer                    heads,
           phk_egress_admit_if.writer                    admit,
    output logic                                         pop_valid,
    output logic                      [        VC_W-1:0] pop_vc,
    input  logic                                         abandon_valid,
    input  logic                      [      DESC_W-1:0] abandon_desc,
    input  logic                      [      PAGE_W-1:0] free_page,
    output logic                                         alloc_valid,
    output logic                                         link_valid,
    output logic                      [      PAGE_W-1:0] link_from,
    input  logic                                         popped_error,
    output logic                                         store_write,
    output logic                      [STORE_ADDR_W-1:0] store_addr,
           phk_egress_progress_if.tx                     progress
);

  typedef enum logic [1:0] {
    VC_IDLE,
    VC_STORE,
    VC_DROP
  } vc_state_e;

  vc_state_e [NUM_VCS-1:0] state_q;
  logic [NUM_VCS-1:0][DESC_W-1:0] desc_q;
  logic [NUM_VCS-1:0][LEN_W-1:0] index_q;
  logic [NUM_VCS-1:0][PAGE_W-1:0] page_q;
  logic [NUM_VCS-1:0] next_valid_q;
  logic [NUM_VCS-1:0] page_start_q;
  logic [NUM_VCS-1:0] next_store_q;
  logic [NUM_VCS-1:0][DESC_W-1:0] next_desc_q;
  logic [NUM_VCS-1:0][PAGE_W-1:0] first_page_q;
  logic [NUM_VCS-1:0] error_seen_q;
  logic [VC_W-1:0] popped_vc_q;
  logic progress_error_q;

  logic [NUM_VCS-1:0] request;
  logic [NUM_VCS-1:0] grant;
  // verilator lint_off UNUSEDSIGNAL
  // the header of a written flit already sits in its descriptor
  landing_entry_t flit;
  // verilator lint_on UNUSEDSIGNAL
  logic is_tail;
  logic stored;
  logic new_page;
  logic [PAGE_W-1:0] page;
  logic [LEN_W-1:0] index;
  logic [DESC_W-1:0] write_desc;
  logic is_first;
  logic [PAGE_W-1:0] first_page;
  logic error_seen;
  logic earlier_error;

  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      request[v] = (state_q[v] != VC_IDLE) && heads.front_valid[v];
      admit.vc_idle[v] = (state_q[v] == VC_IDLE);
      admit.vc_lookahead[v] = (state_q[v] != VC_IDLE) && !next_valid_q[v];
      admit.vc_leaving[v] = pop_valid && (pop_vc == VC_W'(v)) && is_tail && !next_valid_q[v];
    end
  end

  phk_rr_arb #(
      .N(NUM_VCS)
  ) u_pop_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (request),
      .update(1'b1),
      .grant (grant)
  );

  always_comb begin
    pop_vc = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (grant[v]) pop_vc = VC_W'(v);
    end
  end

  assign pop_valid = |request;
  assign flit = heads.front[pop_vc];
  assign is_tail = flit.ctrl.ftype[1];
  assign index = index_q[pop_vc];

  // a packet abandoned by the reader in this cycle is no longer written
  assign stored = pop_valid && (state_q[pop_vc] == VC_STORE) &&
      !(abandon_valid && (abandon_desc == write_desc));
  // Page starts are kept as flags so that the page choice does not wait for the store
  // address, which drives every macro of the store.
  assign new_page = page_start_q[pop_vc];
  assign page = new_page ? free_page : page_q[pop_vc];

  // page chain
  assign alloc_valid = stored && new_page;
  assign link_valid = stored && new_page && (index != '0);
  assign link_from = page_q[pop_vc];

  // The payload comes out of the landing RAM a cycle after the pop, so the store is
  // written then, in the same cycle as the progress word. The reader keeps off the newest
  // flit of that word for one cycle. The payload goes from the landing unit straight to
  // the store in phk_egress and does not pass through this unit.

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_write <= 1'b0;
    end else begin
      store_write <= stored;
    end
  end

  always_ff @(posedge clk) begin
    store_addr <= {page, index[OFFSET_W-1:0]};
  end

  // progress, with the packet's first page and error so far for the descriptor table
  assign write_desc = desc_q[pop_vc];
  assign is_first = (index == '0);
  assign first_page = is_first ? page : first_page_q[pop_vc];
  // A double error in the landing payload RAM is found a cycle after the pop, in time for
  // the progress word of that flit and for the next pop of the same vc.
  assign earlier_error = error_seen_q[pop_vc] || (popped_error && (popped_vc_q == pop_vc));
  assign error_seen = (!is_first && earlier_error) || flit.ctrl.poison || flit.ctrl.error;
  assign progress.error = progress_error_q || popped_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      progress.valid <= 1'b0;
    end else begin
      progress.valid <= stored;
    end
  end

  always_ff @(posedge clk) begin
    progress.desc <= write_desc;
    progress.first_page <= first_page;
    progress.page <= page;
    progress.written <= index + 1'b1;
    progress.tail <= is_tail;
    progress_error_q <= error_seen;
    progress.error_tail <= is_tail && flit.ctrl.error;
  end

  // a head decided while the previous tail waits is held as the next packet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= {NUM_VCS{VC_IDLE}};
      desc_q <= '0;
      index_q <= '0;
      page_start_q <= '1;
      page_q <= '0;
      next_valid_q <= '0;
      next_store_q <= '0;
      next_desc_q <= '0;
      first_page_q <= '0;
      error_seen_q <= '0;
      popped_vc_q <= '0;
    end else begin
      popped_vc_q <= pop_vc;
      if (popped_error) begin
        error_seen_q[popped_vc_q] <= 1'b1;
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        if (abandon_valid && (state_q[v] == VC_STORE) && (desc_q[v] == abandon_desc)) begin
          state_q[v] <= VC_DROP;
        end
        if (abandon_valid && next_valid_q[v] && (next_desc_q[v] == abandon_desc)) begin
          next_store_q[v] <= 1'b0;
        end
      end
      if (pop_valid) begin
        index_q[pop_vc] <= index + 1'b1;
        page_start_q[pop_vc] <= (index[OFFSET_W-1:0] == OFFSET_W'(PAGE_FLITS - 1));
        error_seen_q[pop_vc] <= error_seen;
        if (stored) begin
          page_q[pop_vc] <= page;
          first_page_q[pop_vc] <= first_page;
        end
        if (is_tail) begin
          index_q[pop_vc] <= '0;
          page_start_q[pop_vc] <= 1'b1;
          state_q[pop_vc] <= VC_IDLE;
          if (next_valid_q[pop_vc]) begin
            state_q[pop_vc] <= (next_store_q[pop_vc] &&
                !(abandon_valid && (abandon_desc == next_desc_q[pop_vc]))) ? VC_STORE : VC_DROP;
            desc_q[pop_vc] <= next_desc_q[pop_vc];
            next_valid_q[pop_vc] <= 1'b0;
          end
        end
      end
      if (admit.valid) begin
        if ((state_q[admit.vc] == VC_IDLE) || (pop_valid && is_tail && (pop_vc == admit.vc))) begin
          state_q[admit.vc] <= admit.store ? VC_STORE : VC_DROP;
          desc_q[admit.vc] <= admit.desc;
          index_q[admit.vc] <= '0;
          page_start_q[admit.vc] <= 1'b1;
        end else begin
          next_valid_q[admit.vc] <= 1'b1;
          next_store_q[admit.vc] <= admit.store;
          next_desc_q[admit.vc]  <= admit.desc;
        end
      end
    end
  end

endmodule
