// Page allocator unit testbench

module tb_page_alloc;
  import yr_pkg::*;
  import page_alloc_model_pkg::*;

  localparam int NumLanes = NUM_COUNT_LANES;
  localparam int PagesW = POOL_PAGES_W;
  localparam int Lists = NUM_FREE_LISTS;
  localparam int Tenants = NUM_TENANTS;
  localparam longint WatchdogCycles = 3_000_000;
  localparam int IdleTimeout = 100_000;
  localparam int WalkPages = 2048;
  localparam int MaxLimit = (1 << PagesW) - 1;
  localparam int MaxErrors = 20;

  logic clk;
  logic rst_n;

  logic [PagesW-1:0] pool_pages;
  logic restart;
  logic hold;
  logic held;
  logic [Tenants-1:0][PagesW-1:0] reserve;
  logic [Tenants-1:0][PagesW-1:0] limit;
  logic [Tenants-1:0][PagesW-1:0] used;
  logic [Tenants-1:0][PagesW-1:0] deferred;
  logic [PagesW-1:0] free_pages;
  logic [Tenants-1:0] job_live;
  logic retire_valid;
  logic retire_ready;
  tenant_t retire_tenant;
  logic reserve_valid;
  logic reserve_ready;
  reserve_req_t reserve_req;
  logic reserve_rsp_valid;
  logic reserve_rsp_ready;
  reserve_rsp_t reserve_rsp;
  logic take_valid;
  logic take_ready;
  alloc_req_t take_req;
  logic take_rsp_valid;
  logic take_rsp_ready;
  page_t take_rsp;
  logic [NumLanes-1:0] count_valid;
  logic [NumLanes-1:0] count_ready;
  count_req_t [NumLanes-1:0] count_req;
  logic [NumLanes-1:0] count_rsp_valid;
  logic [NumLanes-1:0] count_rsp_ready;
  count_rsp_t [NumLanes-1:0] count_rsp;
  logic debug_valid;
  logic debug_ready;
  page_t debug_page;
  logic debug_rsp_valid;
  logic debug_rsp_ready;
  count_rsp_t debug_rsp;

  yr_page_alloc u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .pool_pages_i       (pool_pages),
      .restart_i          (restart),
      .hold_i             (hold),
      .held_o             (held),
      .reserve_i          (reserve),
      .limit_i            (limit),
      .used_o             (used),
      .deferred_o         (deferred),
      .free_pages_o       (free_pages),
      .job_live_i         (job_live),
      .retire_valid_i     (retire_valid),
      .retire_ready_o     (retire_ready),
      .retire_tenant_i    (retire_tenant),
      .reserve_valid_i    (reserve_valid),
      .reserve_ready_o    (reserve_ready),
      .reserve_req_i      (reserve_req),
      .reserve_rsp_valid_o(reserve_rsp_valid),
      .reserve_rsp_ready_i(reserve_rsp_ready),
      .reserve_rsp_o      (reserve_rsp),
      .take_valid_i       (take_valid),
      .take_ready_o       (take_ready),
      .take_req_i         (take_req),
      .take_rsp_valid_o   (take_rsp_valid),
      .take_rsp_ready_i   (take_rsp_ready),
      .take_rsp_o         (take_rsp),
      .count_valid_i      (count_valid),
      .count_ready_o      (count_ready),
      .count_req_i        (count_req),
      .count_rsp_valid_o  (count_rsp_valid),
      .count_rsp_ready_i  (count_rsp_ready),
      .count_rsp_o        (count_rsp),
      .debug_valid_i      (debug_valid),
      .debug_ready_o      (debug_ready),
      .debug_page_i       (debug_page),
      .debug_rsp_valid_o  (debug_rsp_valid),
      .debug_rsp_ready_i  (debug_rsp_ready),
      .debug_rsp_o        (debug_rsp)
  );

  page_alloc_model model;

  // Requests waiting to be driven and requests waiting for their answer
  typedef struct {
    reserve_req_t req;
    status_e      at_accept;
  } reserve_sent_t;

  typedef struct {
    count_req_t req;
    int         retires;
  } count_sent_t;

  typedef struct {
    alloc_req_t req;
    page_t      page;
    int         accepted[NumLanes];
  } take_done_t;

  reserve_req_t reserve_queue[$];
  reserve_sent_t reserve_sent[$];
  alloc_req_t take_queue[$];
  alloc_req_t take_sent[$];
  take_done_t take_wait[$];
  int lane_accepted[NumLanes];
  int lane_answered[NumLanes];
  count_req_t lane_queue[NumLanes][$];
  count_sent_t lane_sent[NumLanes][$];
  page_t debug_queue[$];
  page_t debug_sent[$];
  int retire_queue[$];

  // Knobs of the current test step
  int gap_pct;
  int stall_pct;
  bit strict_lists;
  bit exact_reserve;
  bit defer_known;
  bit check_claims;

  // Stimulus bookkeeping, ahead of the model by the requests in flight
  int gen_reserved[Tenants];
  int shadow[NUM_PAGES];
  int inflight[NUM_PAGES];
  int inflight_dec[NUM_PAGES];
  bit frozen[NUM_PAGES];
  int live_pages[$];
  int live_pos[NUM_PAGES];
  page_t taken_log[$];
  status_e reserve_log[$];

  int stat_status[status_e];
  int stat_takes;
  int stat_updates;
  int stat_released;
  int stat_deferred;
  int stat_overflow;
  int stat_late_defer;

  longint cycle;
  longint first_accept;
  longint last_response;
  int errors;
  int checks;
  int seed;

  // Start reset with an edge, so that a random start state is reset before the first clock
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    forever #5 clk = ~clk;
  end

  // Report a failed check and go on
  function automatic void fail(string what);
    errors++;
    $display("FAIL: cycle %0d: %s", cycle, what);
    if (errors >= MaxErrors) begin
      $fatal(1, "FAIL: stopping after %0d errors", errors);
    end
  endfunction

  function automatic void expect_true(bit ok, string what);
    checks++;
    if (!ok) begin
      fail(what);
    end
  endfunction

  // Live-page set for the random stimulus
  function automatic void live_add(int page);
    live_pos[page] = live_pages.size();
    live_pages.push_back(page);
  endfunction

  function automatic void live_remove(int page);
    int pos;
    int last;
    pos = live_pos[page];
    last = live_pages[live_pages.size()-1];
    live_pages[pos] = last;
    live_pos[last] = pos;
    void'(live_pages.pop_back());
    live_pos[page] = -1;
  endfunction

  // Monitor answers and accepted requests, then drive the next requests
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "FAIL: watchdog at cycle %0d", cycle);
    end
    if (!rst_n) begin
      expect_true(
          !reserve_ready && !take_ready && (count_ready == '0) && !debug_ready && !retire_ready,
          "a port is ready in reset");
      reserve_valid <= 1'b0;
      take_valid <= 1'b0;
      count_valid <= '0;
      debug_valid <= 1'b0;
      retire_valid <= 1'b0;
    end else begin
      on_answers();
      on_accepts();
      check_hold();
      drive();
      if (check_claims) begin
        int used_now[Tenants];
        for (int t = 0; t < Tenants; t++) begin
          used_now[t] = int'(used[t]);
          if (used_now[t] > model.limit[t]) begin
            fail($sformatf(
                 "tenant %0d uses %0d pages over its limit %0d", t, used_now[t], model.limit[t]));
          end
        end
        if (!model.reserves_covered(used_now)) begin
          fail($sformatf("cycle %0d: the free pages no longer cover the unused reserves", cycle));
        end
      end
    end
  end

  task automatic on_answers();
    if (reserve_rsp_valid && reserve_rsp_ready) begin
      reserve_sent_t sent;
      status_e now;
      sent = reserve_sent.pop_front();
      last_response = cycle;
      if (sent.req.op == RSV_RELEASE) begin
        string problem;
        problem = model.give_back(int'(sent.req.tenant), int'(sent.req.pages));
        expect_true(problem == "", problem);
        expect_true(reserve_rsp.status == ST_OK, "a release was not answered OK");
      end else begin
        now = model.decide(int'(sent.req.tenant), int'(sent.req.pages));
        if (exact_reserve) begin
          expect_true(reserve_rsp.status == sent.at_accept && reserve_rsp.status == now, $sformatf(
                      "tenant %0d asking %0d: got %s, expected %s",
                      sent.req.tenant,
                      sent.req.pages,
                      reserve_rsp.status.name(),
                      sent.at_accept.name()
                      ));
        end else begin
          expect_true((sent.at_accept != ST_OK) || (reserve_rsp.status == ST_OK), $sformatf(
                      "tenant %0d asking %0d refused with %s though the grant rule passed",
                      sent.req.tenant,
                      sent.req.pages,
                      reserve_rsp.status.name()
                      ));
        end
        if (reserve_rsp.status == ST_OK) begin
          model.grant(int'(sent.req.tenant), int'(sent.req.pages));
          gen_reserved[sent.req.tenant] += int'(sent.req.pages);
        end
      end
      reserve_log.push_back(reserve_rsp.status);
      if (sent.req.op == RSV_RESERVE) begin
        stat_status[reserve_rsp.status]++;
      end
    end

    // Judge a take only once every update accepted before it has answered, because a
    // response held back on a lane may carry the release of the page taken
    if (take_rsp_valid && take_rsp_ready) begin
      take_done_t done;
      done.req = take_sent.pop_front();
      done.page = take_rsp;
      done.accepted = lane_accepted;
      take_wait.push_back(done);
      last_response = cycle;
    end

    for (int i = 0; i < NumLanes; i++) begin
      if (count_rsp_valid[i] && count_rsp_ready[i]) begin
        count_sent_t sent;
        string problem;
        int page;
        bit retired;
        sent = lane_sent[i].pop_front();
        page = int'(sent.req.page);
        last_response = cycle;
        retired = model.retires[model.owner[page]] != sent.retires;
        problem =
            model.update(sent.req.op, page, count_rsp[i], defer_known, !defer_known && retired);
        expect_true(problem == "", $sformatf("lane %0d: %s", i, problem));
        inflight[page]--;
        if (sent.req.op == CNT_DEC) begin
          inflight_dec[page]--;
        end
        lane_answered[i]++;
        stat_updates++;
        stat_released += count_rsp[i].released;
        stat_deferred += count_rsp[i].deferred;
        stat_overflow += count_rsp[i].overflow;
        stat_late_defer += count_rsp[i].deferred && retired;
      end
    end

    while (take_wait.size() != 0) begin
      bit ready_to_judge;
      ready_to_judge = 1'b1;
      for (int i = 0; i < NumLanes; i++) begin
        if (take_wait[0].accepted[i] > lane_answered[i]) begin
          ready_to_judge = 1'b0;
        end
      end
      if (!ready_to_judge) begin
        break;
      end
      begin
        take_done_t done;
        string problem;
        done = take_wait.pop_front();
        problem =
            model.take(int'(done.req.tenant), int'(done.req.list), int'(done.page), strict_lists);
        expect_true(problem == "", problem);
        taken_log.push_back(done.page);
        stat_takes++;
        shadow[done.page] = 1;
        live_add(int'(done.page));
      end
    end

    if (debug_rsp_valid && debug_rsp_ready) begin
      page_t page;
      page = debug_sent.pop_front();
      last_response = cycle;
      expect_true(
          (debug_rsp.page == page) && (int'(debug_rsp.count) == model.count[page]) &&
                  (int'(debug_rsp.owner) == model.owner[page]) && !debug_rsp.released &&
                  !debug_rsp.overflow,
          $sformatf(
          "debug read of page %0d: got count %0d owner %0d, expected %0d and %0d",
          page,
          debug_rsp.count,
          debug_rsp.owner,
          model.count[page],
          model.owner[page]
          ));
      frozen[page] = 1'b0;
    end
  endtask

  // While the reservations are held none is accepted, and once the allocator reports them held
  // no charge grows
  logic [Tenants-1:0][PagesW-1:0] used_last;
  logic hold_last;
  int held_cycles;
  int reserve_accepts;
  int restarts_queued;
  int restarts_reading;
  logic [Lists-1:0] list_queued;
  logic [Lists-1:0] list_linking;

  // Probe the lists for work left in them when the pool restarts
  for (genvar l = 0; l < Lists; l++) begin : g_probe
    assign list_queued[l]  = u_dut.g_list[l].u_list.queue_count_q != '0;
    assign list_linking[l] = u_dut.g_list[l].u_list.link_req_q;
  end

  task automatic check_hold();
    if (hold && reserve_valid && reserve_ready) begin
      fail("a reservation was accepted while held");
    end
    if (held) begin
      held_cycles++;
      if (!hold_last) begin
        fail("held without a hold in the cycle before");
      end
      for (int t = 0; t < Tenants; t++) begin
        if (used[t] > used_last[t]) begin
          fail($sformatf("tenant %0d charge grew from %0d to %0d while held", t, used_last[t],
                         used[t]));
        end
      end
    end
    used_last <= used;
    hold_last <= hold;
  endtask

  // A reservation is judged with the model as it stands before a retire of the same cycle
  task automatic on_accepts();
    if (reserve_valid && reserve_ready) begin
      reserve_sent.push_back(
          '{req: reserve_req,
          at_accept: model.decide(int'(reserve_req.tenant), int'(reserve_req.pages))});
      reserve_accepts++;
      note_accept();
    end
    if (take_valid && take_ready) begin
      take_sent.push_back(take_req);
      note_accept();
    end
    for (int i = 0; i < NumLanes; i++) begin
      if (count_valid[i] && count_ready[i]) begin
        lane_sent[i].push_back('{req: count_req[i],
                               retires: model.retires[model.owner[count_req[i].page]]});
        lane_accepted[i]++;
        note_accept();
      end
    end
    if (debug_valid && debug_ready) begin
      debug_sent.push_back(debug_page);
    end
    if (retire_valid && retire_ready) begin
      model.retire(int'(retire_tenant));
      model.live[retire_tenant] = 1'b0;
      job_live[retire_tenant] <= 1'b0;
    end
  endtask

  function automatic void note_accept();
    if (first_accept < 0) begin
      first_accept = cycle;
    end
  endfunction

  function automatic bit go();
    return ($urandom_range(99) >= gap_pct);
  endfunction

  task automatic drive();
    if (!reserve_valid || reserve_ready) begin
      reserve_valid <= 1'b0;
      if ((reserve_queue.size() != 0) && go()) begin
        reserve_valid <= 1'b1;
        reserve_req   <= reserve_queue.pop_front();
      end
    end
    if (!take_valid || take_ready) begin
      take_valid <= 1'b0;
      if ((take_queue.size() != 0) && go()) begin
        take_valid <= 1'b1;
        take_req   <= take_queue.pop_front();
      end
    end
    for (int i = 0; i < NumLanes; i++) begin
      if (!count_valid[i] || count_ready[i]) begin
        count_valid[i] <= 1'b0;
        if ((lane_queue[i].size() != 0) && go()) begin
          count_valid[i] <= 1'b1;
          count_req[i]   <= lane_queue[i].pop_front();
        end
      end
    end
    if (!debug_valid || debug_ready) begin
      debug_valid <= 1'b0;
      if ((debug_queue.size() != 0) && go()) begin
        debug_valid <= 1'b1;
        debug_page  <= debug_queue.pop_front();
      end
    end
    if (!retire_valid || retire_ready) begin
      retire_valid <= 1'b0;
      if (retire_queue.size() != 0) begin
        retire_valid  <= 1'b1;
        retire_tenant <= tenant_t'(retire_queue.pop_front());
      end
    end
    reserve_rsp_ready <= ($urandom_range(99) >= stall_pct);
    take_rsp_ready <= ($urandom_range(99) >= stall_pct);
    debug_rsp_ready <= ($urandom_range(99) >= stall_pct);
    for (int i = 0; i < NumLanes; i++) begin
      count_rsp_ready[i] <= ($urandom_range(99) >= stall_pct);
    end
  endtask

  function automatic bit busy();
    bit lanes;
    lanes = 1'b0;
    for (int i = 0; i < NumLanes; i++) begin
      lanes |= (lane_queue[i].size() != 0) || (lane_sent[i].size() != 0) || count_valid[i];
    end
    return lanes || (reserve_queue.size() != 0) || (reserve_sent.size() != 0) || reserve_valid ||
        (take_queue.size() != 0) || (take_sent.size() != 0) || take_valid ||
        (take_wait.size() != 0) ||
        (debug_queue.size() != 0) || (debug_sent.size() != 0) || debug_valid ||
        (retire_queue.size() != 0) || retire_valid;
  endfunction

  // Wait for every request to be answered and the lists to settle
  task automatic wait_idle();
    int waited;
    waited = 0;
    while (busy()) begin
      @(posedge clk);
      waited++;
      if (waited > IdleTimeout) begin
        $fatal(1, "FAIL: traffic did not drain within %0d cycles", IdleTimeout);
      end
    end
    repeat (8) @(posedge clk);
  endtask

  // Compare the charges and the free total with the model
  task automatic check_counters(string where);
    for (int t = 0; t < Tenants; t++) begin
      expect_true(int'(used[t]) == model.used[t], $sformatf(
                  "%s: tenant %0d used %0d, expected %0d", where, t, used[t], model.used[t]));
      expect_true(int'(deferred[t]) == model.deferred_pages[t].size(), $sformatf(
                  "%s: tenant %0d deferred %0d, expected %0d",
                  where,
                  t,
                  deferred[t],
                  model.deferred_pages[t].size()
                  ));
    end
    expect_true(int'(free_pages) == model.free_pages(), $sformatf(
                "%s: %0d free pages, expected %0d", where, free_pages, model.free_pages()));
  endtask

  task automatic clear_stats();
    stat_status.delete();
    stat_takes = 0;
    stat_updates = 0;
    stat_released = 0;
    stat_deferred = 0;
    stat_overflow = 0;
    stat_late_defer = 0;
  endtask

  task automatic print_stats(string name);
    $display("STATS: %s: reservations OK %0d, QUOTA_EXCEEDED %0d, POOL_EMPTY %0d", name,
             stat_status[ST_OK], stat_status[ST_QUOTA_EXCEEDED], stat_status[ST_POOL_EMPTY]);
    $display("STATS: %s: %0d takes, %0d updates, %0d released, %0d deferred, %0d overflows", name,
             stat_takes, stat_updates, stat_released, stat_deferred, stat_overflow);
  endtask

  task automatic report(string name, int errors_before);
    if (errors == errors_before) begin
      $display("PASS: %s", name);
    end else begin
      $display("FAIL: %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  // Settings
  task automatic configure(int reserve_pages[Tenants], int limit_pages[Tenants]);
    for (int t = 0; t < Tenants; t++) begin
      reserve[t] = PagesW'(reserve_pages[t]);
      limit[t] = PagesW'(limit_pages[t]);
      model.reserve[t] = reserve_pages[t];
      model.limit[t] = limit_pages[t];
    end
    repeat (2) @(posedge clk);
  endtask

  task automatic configure_open();
    int r[Tenants];
    int l[Tenants];
    for (int t = 0; t < Tenants; t++) begin
      r[t] = 0;
      l[t] = MaxLimit;
    end
    configure(r, l);
  endtask

  task automatic set_live(int tenant, bit value);
    job_live[tenant]   = value;
    model.live[tenant] = value;
    @(posedge clk);
  endtask

  // Reset in the middle of whatever runs, and access the ports in the first cycle after it
  task automatic reset_dut(int pool);
    #2;
    rst_n = 1'b0;
    reserve_queue.delete();
    reserve_sent.delete();
    take_queue.delete();
    take_sent.delete();
    take_wait.delete();
    debug_queue.delete();
    debug_sent.delete();
    retire_queue.delete();
    for (int i = 0; i < NumLanes; i++) begin
      lane_queue[i].delete();
      lane_sent[i].delete();
      lane_accepted[i] = 0;
      lane_answered[i] = 0;
    end
    live_pages.delete();
    taken_log.delete();
    reserve_log.delete();
    for (int p = 0; p < NUM_PAGES; p++) begin
      shadow[p] = 0;
      inflight[p] = 0;
      inflight_dec[p] = 0;
      frozen[p] = 1'b0;
      live_pos[p] = -1;
    end
    for (int t = 0; t < Tenants; t++) begin
      gen_reserved[t] = 0;
    end
    job_live   = '0;
    pool_pages = PagesW'(pool);
    model.clear(pool);
    for (int t = 0; t < Tenants; t++) begin
      model.live[t] = 1'b0;
    end
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    reserve_queue.push_back('{op: RSV_RESERVE, tenant: 4'd0, pages: '0});
    debug_queue.push_back(page_t'(pool - 1));
  endtask

  // Stimulus
  task automatic reserve_pages(int tenant, int pages, status_e expected);
    int logged;
    wait_idle();
    logged = reserve_log.size();
    reserve_queue.push_back('{op: RSV_RESERVE, tenant: tenant_t'(tenant), pages: PagesW'(pages)
                            });
    wait_idle();
    expect_true((reserve_log.size() == logged + 1) && (reserve_log[logged] == expected), $sformatf(
                "tenant %0d asking %0d pages: got %s, expected %s",
                tenant,
                pages,
                reserve_log[logged].name(),
                expected.name()
                ));
  endtask

  task automatic return_pages(int tenant, int pages);
    reserve_queue.push_back('{op: RSV_RELEASE, tenant: tenant_t'(tenant), pages: PagesW'(pages)
                            });
    gen_reserved[tenant] -= pages;
  endtask

  task automatic take_page(int tenant, int list);
    take_queue.push_back('{tenant: tenant_t'(tenant), list: LIST_W'(list)});
    gen_reserved[tenant]--;
  endtask

  task automatic count_op(int lane, count_op_e op, int page);
    lane_queue[lane].push_back('{op: op, page: page_t'(page)});
    inflight[page]++;
    if (op == CNT_INC) begin
      shadow[page]++;
    end else if (op == CNT_DEC) begin
      shadow[page]--;
      inflight_dec[page]++;
      if (shadow[page] == 0) begin
        live_remove(page);
      end
    end
  endtask

  task automatic retire_job(int tenant);
    retire_queue.push_back(tenant);
    wait_idle();
  endtask

  // Free every page, then hand out the whole pool once and check that each page came back
  task automatic check_partition(string where);
    int errors_before;
    int free_now;
    errors_before = errors;
    wait_idle();
    for (int t = 0; t < Tenants; t++) begin
      if (gen_reserved[t] > 0) begin
        return_pages(t, gen_reserved[t]);
      end
    end
    wait_idle();
    for (int t = 0; t < Tenants; t++) begin
      if (job_live[t]) begin
        retire_job(t);
      end
    end
    check_counters(where);
    configure_open();
    free_now = model.free_pages();
    strict_lists = 1'b1;
    reserve_pages(0, free_now, ST_OK);
    taken_log.delete();
    for (int k = 0; k < free_now; k++) begin
      take_page(0, k % Lists);
    end
    wait_idle();
    expect_true(taken_log.size() == free_now, $sformatf(
                "%s: %0d of %0d takes answered", where, taken_log.size(), free_now));
    for (int p = 0; p < model.pool; p++) begin
      if (model.state[p] != PAGE_TAKEN) begin
        fail($sformatf(
             "%s: page %0d is %s after the pool was handed out", where, p, model.state[p].name()));
        break;
      end
    end
    expect_true(free_pages == '0, $sformatf("%s: %0d pages still free", where, free_pages));
    check_counters(where);
    reserve_pages(1, 1, ST_POOL_EMPTY);
    report($sformatf("%s: partition of %0d pages", where, model.pool), errors_before);
  endtask

  // Random reservations, takes, updates and reads on four lanes
  task automatic random_traffic(int steps, int max_ask, int quiesce_every, bit toggle_jobs);
    for (int k = 0; k < steps; k++) begin
      int r;
      @(posedge clk);
      r = $urandom_range(99);

      if ((r < 8) && (reserve_queue.size() == 0) && (reserve_sent.size() == 0) && !reserve_valid) begin
        reserve_queue.push_back('{op: RSV_RESERVE, tenant: tenant_t'($urandom_range(Tenants - 1)),
                                pages: PagesW'($urandom_range(max_ask, 1))});
      end else if ((r < 10) && (reserve_queue.size() == 0)) begin
        int t;
        t = $urandom_range(Tenants - 1);
        if (gen_reserved[t] > 0) begin
          return_pages(t, $urandom_range(gen_reserved[t], 1));
        end
      end

      if (take_queue.size() < 4) begin
        int t;
        t = $urandom_range(Tenants - 1);
        if (gen_reserved[t] > 0) begin
          take_page(t, $urandom_range(Lists - 1));
        end
      end

      // Keep each page on one lane, because updates on different lanes may be applied in any order
      for (int n = 0; n < NumLanes; n++) begin
        if ((live_pages.size() != 0) && ($urandom_range(99) < 70)) begin
          int page;
          int pick;
          int i;
          page = live_pages[$urandom_range(live_pages.size()-1)];
          i = (page >> LIST_W) % NumLanes;
          if (!frozen[page] && (lane_queue[i].size() < 3)) begin
            pick = $urandom_range(99);
            if ((pick < 45) && (shadow[page] < 255)) begin
              count_op(i, CNT_INC, page);
            end else if (pick < 85) begin
              count_op(i, CNT_DEC, page);
            end else begin
              count_op(i, CNT_READ, page);
            end
          end
        end
      end

      if (($urandom_range(99) < 3) && (live_pages.size() != 0)) begin
        int page;
        page = live_pages[$urandom_range(live_pages.size()-1)];
        if ((inflight[page] == 0) && !frozen[page]) begin
          frozen[page] = 1'b1;
          debug_queue.push_back(page_t'(page));
        end
      end

      if ((quiesce_every != 0) && (k % quiesce_every == quiesce_every - 1)) begin
        wait_idle();
        check_counters($sformatf("step %0d", k));
        if (toggle_jobs) begin
          int t;
          t = $urandom_range(Tenants - 1);
          if (job_live[t]) begin
            retire_job(t);
          end else begin
            set_live(t, 1'b1);
          end
        end
      end
    end
  endtask

  task automatic dr9_case();
    int errors_before;
    int r[Tenants];
    int l[Tenants];
    errors_before = errors;
    for (int t = 0; t < Tenants; t++) begin
      r[t] = 0;
      l[t] = 64;
    end
    r[3] = 8;
    r[5] = 4;
    l[3] = 10;
    configure(r, l);
    exact_reserve = 1'b1;
    strict_lists  = 1'b1;

    reserve_pages(3, 7, ST_OK);
    for (int k = 0; k < 7; k++) begin
      take_page(3, 0);
    end
    wait_idle();
    reserve_pages(0, 51, ST_OK);
    reserve_pages(3, 3, ST_POOL_EMPTY);
    reserve_pages(5, 4, ST_OK);
    reserve_pages(3, 1, ST_OK);
    reserve_pages(3, 1, ST_OK);
    reserve_pages(3, 2, ST_QUOTA_EXCEEDED);
    reserve_pages(0, 1, ST_POOL_EMPTY);
    expect_true(int'(used[3]) == 9 && int'(used[5]) == 4 && int'(used[0]) == 51,
                "DR-9: charges after the grants");
    return_pages(0, 10);
    wait_idle();
    reserve_pages(3, 2, ST_QUOTA_EXCEEDED);
    reserve_pages(7, 10, ST_OK);
    reserve_pages(7, 1, ST_POOL_EMPTY);

    // Take every reserved page, each list running dry in turn
    for (int t = 0; t < Tenants; t++) begin
      while (gen_reserved[t] > 0) begin
        take_page(t, 0);
      end
    end
    wait_idle();
    expect_true(free_pages == '0, "DR-9: pool not exhausted");
    check_counters("DR-9");
    report("DR-9 reserve boundary, tenant 3 reserve 8 holds 7 asks 3, tenant 5 gets its 4",
           errors_before);
  endtask

  task automatic time_takes(int tenant, int pages, int list, bit rotate, string name, int slack);
    longint cycles;
    first_accept = -1;
    for (int k = 0; k < pages; k++) begin
      take_page(tenant, rotate ? ((list + k) % Lists) : list);
    end
    wait_idle();
    cycles = last_response - first_accept + 1;
    $display("MEASURE: %s: %0d takes in %0d cycles", name, pages, cycles);
    expect_true(cycles <= pages + slack, $sformatf(
                "%s: %0d takes took %0d cycles", name, pages, cycles));
  endtask

  // Send pages[k] on lane k % 4, four per cycle, and time it
  task automatic walk(page_t pages[$], count_op_e op, string name, int slack);
    longint cycles;
    int lanes_cycles;
    first_accept = -1;
    for (int k = 0; k < pages.size(); k++) begin
      count_op(k % NumLanes, op, int'(pages[k]));
    end
    wait_idle();
    cycles = last_response - first_accept + 1;
    lanes_cycles = (pages.size() + NumLanes - 1) / NumLanes;
    $display("MEASURE: %s: %0d updates in %0d cycles (%0d per lane)", name, pages.size(), cycles,
             lanes_cycles);
    expect_true(cycles <= lanes_cycles + slack, $sformatf(
                "%s: %0d cycles for %0d updates", name, cycles, pages.size()));
  endtask

  task automatic pool_4096_cases();
    int errors_before;
    page_t all_pages[$];
    page_t list_pages[$];
    page_t walk_pages[$];
    page_t defer_pages[$];
    page_t shared;
    int collide[$];

    errors_before = errors;
    configure_open();
    exact_reserve = 1'b1;
    strict_lists  = 1'b1;
    reserve_pages(1, 4096, ST_OK);
    taken_log.delete();
    time_takes(1, 4096, 0, 1'b1, "takes over rotating lists", 8);
    all_pages = taken_log;
    expect_true(free_pages == '0, "pool of 4096 not exhausted");
    walk(all_pages, CNT_DEC, "release walk of 4096 pages", 12);
    check_counters("after the release walk");
    report("4096 takes on rotating lists and a release walk", errors_before);

    // Take one list dry through its links, then fall over to the next list
    errors_before = errors;
    reserve_pages(1, 272, ST_OK);
    taken_log.delete();
    time_takes(1, 256, 9, 1'b0, "takes from one linked list", 8);
    list_pages = taken_log;
    taken_log.delete();
    for (int k = 0; k < 16; k++) begin
      take_page(1, 9);
    end
    wait_idle();
    foreach (taken_log[k]) begin
      expect_true(taken_log[k][LIST_W-1:0] == LIST_W'(10), "empty list 9 did not fall to list 10");
    end
    list_pages = {list_pages, taken_log};
    foreach (list_pages[k]) begin
      count_op(k % NumLanes, CNT_DEC, int'(list_pages[k]));
    end
    wait_idle();
    report("back-to-back takes from one list, fall-over to the next", errors_before);

    // Walk a sequence of 2048 pages whose blocks rotate over the lists from offset 5
    errors_before = errors;
    reserve_pages(2, WalkPages, ST_OK);
    taken_log.delete();
    time_takes(2, WalkPages, 5, 1'b1, "takes of a 2048-page sequence", 8);
    walk_pages = taken_log;
    for (int k = 0; k < WalkPages; k++) begin
      expect_true(walk_pages[k][LIST_W-1:0] == LIST_W'((k + 5) % Lists), $sformatf(
                  "block %0d came from list %0d", k, walk_pages[k][LIST_W-1:0]));
    end
    walk(walk_pages, CNT_INC, "walk of 2048 increments", 8);
    walk(walk_pages, CNT_DEC, "walk of 2048 decrements", 8);
    check_counters("after the walks");
    report("walks of 2048 updates, four banks per cycle", errors_before);

    // Hammer one sub-bank from all lanes, on a few pages and on one page. Answers are never held
    // back here, so those of one page arrive in the order the updates were applied. The lanes
    // may apply them in any order, so a DEC goes out only if no order can reach zero.
    errors_before = errors;
    gap_pct = 10;
    stall_pct = 0;
    for (int k = 0; k < WalkPages; k++) begin
      if ((walk_pages[k][LIST_W-1:0] == LIST_W'(7)) && (collide.size() < 6)) begin
        collide.push_back(int'(walk_pages[k]));
      end
    end
    first_accept = -1;
    for (int k = 0; k < 3000; k++) begin
      int page;
      int pick;
      page = ($urandom_range(1) == 0) ? collide[0] : collide[$urandom_range(collide.size()-1)];
      pick = $urandom_range(99);
      if ((pick < 45) && (shadow[page] < 255)) begin
        count_op(k % NumLanes, CNT_INC, page);
      end else if ((pick < 85) && (model.count[page] - inflight_dec[page] > 1)) begin
        count_op(k % NumLanes, CNT_DEC, page);
      end else begin
        count_op(k % NumLanes, CNT_READ, page);
      end
    end
    wait_idle();
    $display("MEASURE: same sub-bank stream: 3000 updates in %0d cycles",
             last_response - first_accept + 1);
    gap_pct   = 0;
    stall_pct = 0;
    for (int k = 0; k < collide.size(); k++) begin
      while (shadow[collide[k]] > 1) begin
        count_op(k % NumLanes, CNT_DEC, collide[k]);
      end
    end
    wait_idle();
    report("same sub-bank collisions from four lanes", errors_before);

    // Share one page 255 times, overflow it, then free it while its owner has a job
    errors_before = errors;
    shared = walk_pages[100];
    for (int k = 0; k < 254; k++) begin
      count_op(k % NumLanes, CNT_INC, int'(shared));
    end
    wait_idle();
    expect_true(model.count[shared] == 255, "page did not reach 255 sharers");
    for (int i = 0; i < NumLanes; i++) begin
      lane_queue[i].push_back('{op: CNT_INC, page: shared});
      inflight[shared]++;
    end
    debug_queue.push_back(shared);
    wait_idle();
    expect_true(model.count[shared] == 255, "an overflowing increment changed the count");
    set_live(2, 1'b1);
    for (int k = 0; k < 255; k++) begin
      count_op(k % NumLanes, CNT_DEC, int'(shared));
    end
    wait_idle();
    expect_true(model.state[shared] == PAGE_DEFERRED, "the last sharer's release was not deferred");
    check_counters("255 sharers");
    report("count reaching 255 sharers, overflow, deferred release", errors_before);

    // Free the whole sequence during the job, then let another tenant drain the pool
    errors_before = errors;
    for (int k = 0; k < WalkPages; k++) begin
      if (walk_pages[k] != shared) begin
        defer_pages.push_back(walk_pages[k]);
      end
    end
    walk(defer_pages, CNT_DEC, "deferred release walk", 8);
    check_counters("deferred");
    expect_true(int'(deferred[2]) == WalkPages && int'(used[2]) == WalkPages,
                "deferred pages are not all charged to their owner");
    reserve_pages(3, model.free_pages(), ST_OK);
    while (gen_reserved[3] > 0) begin
      take_page(3, $urandom_range(Lists - 1));
    end
    wait_idle();
    expect_true(free_pages == '0, "free pages left beside the deferred ones");
    reserve_pages(3, 1, ST_POOL_EMPTY);

    // Splice at retire and hand the same pages out again
    retire_queue.push_back(2);
    first_accept = cycle;
    while (free_pages == '0) begin
      @(posedge clk);
    end
    $display("MEASURE: splice of %0d deferred pages visible %0d cycles after the retire",
             WalkPages, cycle - first_accept);
    expect_true(cycle - first_accept <= 6, "splice took more than six cycles");
    wait_idle();
    check_counters("after the splice");
    expect_true(int'(used[2]) == 0 && int'(deferred[2]) == 0, "splice left charges behind");
    reserve_pages(4, WalkPages, ST_OK);
    time_takes(4, WalkPages, 0, 1'b1, "takes of spliced pages", 8);
    expect_true(free_pages == '0, "spliced pages were not all handed out again");
    report("deferral while the job is live, splice at retire, reallocation", errors_before);
  endtask

  // Give the allocator a new pool size while no page is charged, as the register block does:
  // hold the reservations, wait until they are held, then restart with the new size
  task automatic restart_pool(int pages, bit prompt = 1'b0);
    if (prompt) begin
      while (busy() || (used != '0)) begin
        @(posedge clk);
      end
    end else begin
      wait_idle();
    end
    #1;
    hold = 1'b1;
    while (!held) begin
      @(posedge clk);
      #1;
    end
    pool_pages = PagesW'(pages);
    restart = 1'b1;
    model.clear(pages);
    @(posedge clk);
    #1;
    restart = 1'b0;
    if (u_dut.restart_q) begin
      restarts_queued += (list_queued != '0);
      restarts_reading += (list_linking != '0);
    end
    @(posedge clk);
    #1;
    hold = 1'b0;
    repeat (4) @(posedge clk);
  endtask

  // Resize the pool as soon as the last page is freed, while freed pages may still wait for their
  // lists, and hand the new pool out on random lists
  task automatic pool_resize_rounds(int rounds);
    int errors_before;
    int sizes[$] = '{16, 15, 1, 16, 5, 1, 64};
    errors_before = errors;
    configure_open();
    exact_reserve = 1'b1;
    strict_lists  = 1'b1;
    foreach (taken_log[n]) begin
      count_op(n % NumLanes, CNT_DEC, int'(taken_log[n]));
    end
    for (int k = 0; k < rounds; k++) begin
      int size;
      int taken;
      size = (k < sizes.size()) ? sizes[k] : $urandom_range(64, 1);
      restart_pool(size, 1'b1);
      check_counters($sformatf("pool resized to %0d", size));
      taken = (k % 3 == 2) ? $urandom_range(size, 1) : size;
      reserve_pages(k % Tenants, taken, ST_OK);
      taken_log.delete();
      for (int n = 0; n < taken; n++) begin
        take_page(k % Tenants, $urandom_range(Lists - 1));
      end
      wait_idle();
      if (taken == size) begin
        reserve_pages((k + 1) % Tenants, 1, ST_POOL_EMPTY);
      end
      check_counters($sformatf("pool of %0d, %0d pages taken", size, taken));
      foreach (taken_log[n]) begin
        count_op(n % NumLanes, CNT_DEC, int'(taken_log[n]));
      end
    end
    wait_idle();
    restart_pool(16, 1'b1);
    $display("STATS: %0d restarts with freed pages queued, %0d with a link access pending",
             restarts_queued, restarts_reading);
    report($sformatf("POOL_PAGES resized %0d times right after the last page was freed", rounds),
           errors_before);
  endtask

  // Hold the reservations with one decision under way and another waiting behind it
  task automatic hold_case();
    int errors_before;
    int waited;
    int accepts;
    errors_before = errors;
    configure_open();
    exact_reserve = 1'b1;
    wait_idle();
    held_cycles = 0;
    accepts = reserve_accepts;
    reserve_queue.push_back('{op: RSV_RESERVE, tenant: 4'd2, pages: PagesW'(3)});
    reserve_queue.push_back('{op: RSV_RESERVE, tenant: 4'd3, pages: PagesW'(2)});
    while (reserve_accepts == accepts) begin
      @(posedge clk);
    end
    #1;
    hold = 1'b1;
    waited = 0;
    while (!held) begin
      @(posedge clk);
      #1;
      waited++;
      expect_true(waited < 20, "reservations not held within 20 cycles");
      if (waited >= 20) break;
    end
    expect_true(int'(used[2]) == 3, "held before the decision under way was charged");
    repeat (12) @(posedge clk);
    expect_true(int'(used[3]) == 0 && reserve_queue.size() + int'(reserve_valid) == 1,
                "the waiting reservation went ahead while held");
    #1;
    hold = 1'b0;
    wait_idle();
    expect_true(int'(used[2]) == 3 && int'(used[3]) == 2, "charges after the hold");
    expect_true(held_cycles >= 12, $sformatf("held for %0d cycles", held_cycles));
    return_pages(2, 3);
    return_pages(3, 2);
    wait_idle();
    check_counters("after the hold");
    report("reservations held, one decided before the hold and one after it", errors_before);
  endtask

  // Shrink a pool whose pages have all been handed out and freed, then grow it under charges
  task automatic pool_resize_cases();
    int errors_before;
    page_t first[$];
    errors_before = errors;
    configure_open();
    exact_reserve = 1'b1;
    strict_lists  = 1'b1;
    reserve_pages(0, 16, ST_OK);
    for (int k = 0; k < 16; k++) begin
      take_page(0, k % Lists);
    end
    wait_idle();
    first = taken_log;
    foreach (first[k]) begin
      count_op(k % NumLanes, CNT_DEC, int'(first[k]));
    end
    wait_idle();
    check_counters("pool 16 freed");

    // Sequences whose offsets lie above the new size fall over to the lists below it
    restart_pool(4);
    check_counters("pool shrunk to 4");
    reserve_pages(1, 4, ST_OK);
    taken_log.delete();
    for (int k = 0; k < 4; k++) begin
      take_page(1, 4 + k);
    end
    wait_idle();
    reserve_pages(2, 1, ST_POOL_EMPTY);
    check_counters("pool of 4 handed out");
    report("POOL_PAGES lowered from 16 to 4 after every page was freed", errors_before);

    // Grow the pool while the four pages stay charged
    errors_before = errors;
    pool_pages = PagesW'(64);
    model.pool = 64;
    for (int p = 4; p < 64; p++) begin
      model.free_in_list[p%Lists]++;
    end
    repeat (4) @(posedge clk);
    check_counters("pool grown to 64");
    first = taken_log;
    foreach (first[k]) begin
      count_op(k % NumLanes, CNT_DEC, int'(first[k]));
    end
    wait_idle();
    check_counters("pool of 64 freed");
    report("POOL_PAGES raised from 4 to 64 with pages charged", errors_before);
  endtask

  // Retire a job while its tenant's pages are being released
  task automatic retire_race();
    int errors_before;
    errors_before = errors;
    defer_known   = 1'b0;
    check_claims  = 1'b0;
    configure_open();
    reserve_pages(6, 200, ST_OK);
    for (int k = 0; k < 200; k++) begin
      take_page(6, k % Lists);
    end
    wait_idle();
    for (int k = 0; k < 200; k++) begin
      count_op(k % NumLanes, CNT_INC, int'(taken_log[k]));
    end
    wait_idle();
    set_live(6, 1'b1);
    clear_stats();
    stall_pct = 30;
    for (int round = 0; round < 2; round++) begin
      for (int k = 0; k < 200; k++) begin
        count_op(k % NumLanes, CNT_DEC, int'(taken_log[k]));
      end
      if (round == 1) begin
        repeat ($urandom_range(40, 10)) @(posedge clk);
        retire_queue.push_back(6);
      end
      wait_idle();
    end
    check_counters("retire race");
    stall_pct   = 0;
    defer_known = 1'b1;
    $display(
        "STATS: retire race: %0d released, %0d deferred, %0d of them answered after the retire",
        stat_released, stat_deferred, stat_late_defer);
    report("retire in the middle of a release walk", errors_before);
  endtask

  // Splice while takes keep a list's link port busy, and into a list that takes are waiting for
  task automatic splice_under_takes();
    int errors_before;
    page_t held[$];
    page_t other[$];
    int from_list;
    errors_before = errors;
    configure_open();
    exact_reserve = 1'b1;
    strict_lists  = 1'b0;
    defer_known   = 1'b0;

    // Tenant 12 frees half of list 5 while tenant 10, whose job is live, holds the other half
    reserve_pages(10, 16, ST_OK);
    for (int k = 0; k < 16; k++) begin
      take_page(10, 5);
    end
    wait_idle();
    held = taken_log;
    taken_log.delete();
    reserve_pages(12, 16, ST_OK);
    for (int k = 0; k < 16; k++) begin
      take_page(12, 5);
    end
    wait_idle();
    foreach (taken_log[k]) begin
      count_op(k % NumLanes, CNT_DEC, int'(taken_log[k]));
    end
    wait_idle();
    set_live(10, 1'b1);
    reserve_pages(11, 16, ST_OK);
    for (int k = 0; k < 16; k++) begin
      take_page(11, 5);
      count_op(k % NumLanes, CNT_DEC, int'(held[k]));
    end
    repeat ($urandom_range(8, 3)) @(posedge clk);
    retire_queue.push_back(10);
    wait_idle();
    check_counters("splice under takes");

    // Tenant 13 defers all of list 6, and tenant 14 waits on that list across the splice
    taken_log.delete();
    reserve_pages(13, 32, ST_OK);
    for (int k = 0; k < 32; k++) begin
      take_page(13, 6);
    end
    wait_idle();
    other = taken_log;
    set_live(13, 1'b1);
    foreach (other[k]) begin
      count_op(k % NumLanes, CNT_DEC, int'(other[k]));
    end
    wait_idle();
    reserve_pages(14, 40, ST_OK);
    taken_log.delete();
    for (int k = 0; k < 40; k++) begin
      take_page(14, 6);
    end
    repeat ($urandom_range(12, 2)) @(posedge clk);
    retire_queue.push_back(13);
    wait_idle();
    from_list = 0;
    foreach (taken_log[k]) begin
      from_list += (taken_log[k][LIST_W-1:0] == LIST_W'(6));
    end
    $display("STATS: splice into an empty list: %0d of 40 waiting takes served by it", from_list);
    expect_true(from_list > 0, "no take was served by the spliced list");
    check_counters("splice into an empty list");
    defer_known = 1'b1;
    report("splices under take traffic", errors_before);
  endtask

  initial begin
    int errors_before;
    int r[Tenants];
    int l[Tenants];

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_page_alloc: seed %0d", seed);

    model = new();
    cycle = 0;
    errors = 0;
    checks = 0;
    gap_pct = 0;
    stall_pct = 0;
    strict_lists = 1'b1;
    exact_reserve = 1'b1;
    defer_known = 1'b1;
    check_claims = 1'b0;
    job_live = '0;
    pool_pages = '0;
    restart = 1'b0;
    hold = 1'b0;
    reserve = '0;
    limit = '0;
    reserve_valid = 1'b0;
    take_valid = 1'b0;
    count_valid = '0;
    debug_valid = 1'b0;
    retire_valid = 1'b0;
    reserve_req = '0;
    take_req = '0;
    count_req = '0;
    debug_page = '0;
    retire_tenant = '0;
    reserve_rsp_ready = 1'b1;
    take_rsp_ready = 1'b1;
    count_rsp_ready = '1;
    debug_rsp_ready = 1'b1;

    // Pool of 64: first-cycle access, reads of unused pages, DR-9
    configure_open();
    reset_dut(64);
    wait_idle();
    errors_before = errors;
    debug_queue.push_back(page_t'(0));
    debug_queue.push_back(page_t'(NUM_PAGES - 1));
    wait_idle();
    report("first access after reset, reads of pages never handed out", errors_before);
    dr9_case();
    check_partition("pool 64");

    // Pool of 16: a hold of the reservations, the pool shrunk to 4 and grown to 64
    reset_dut(16);
    hold_case();
    pool_resize_cases();
    check_partition("pool 64 after a resize");
    pool_resize_rounds(30);
    check_partition("pool 16 after resizes");

    // Pool of 100: random traffic with back-pressure, jobs and retires
    reset_dut(100);
    for (int t = 0; t < Tenants; t++) begin
      r[t] = (t % 4 == 1) ? 4 : 0;
      l[t] = 10 + 4 * (t % 8);
    end
    configure(r, l);
    errors_before = errors;
    exact_reserve = 1'b0;
    strict_lists = 1'b0;
    check_claims = 1'b1;
    gap_pct = 20;
    stall_pct = 20;
    clear_stats();
    random_traffic(6000, 6, 300, 1'b1);
    wait_idle();
    print_stats("pool 100");
    check_counters("pool 100 random");
    report("pool 100: random traffic with jobs, retires and back-pressure", errors_before);
    check_claims = 1'b0;
    gap_pct = 0;
    stall_pct = 0;
    check_partition("pool 100");

    // Reset in the middle of traffic
    reset_dut(100);
    configure(r, l);
    check_claims = 1'b1;
    exact_reserve = 1'b0;
    strict_lists = 1'b0;
    gap_pct = 20;
    stall_pct = 20;
    random_traffic(1500, 6, 0, 1'b0);
    errors_before = errors;
    reset_dut(4096);
    check_claims = 1'b0;
    gap_pct = 0;
    stall_pct = 0;
    exact_reserve = 1'b1;
    strict_lists = 1'b1;
    wait_idle();
    check_counters("after a reset in traffic");
    report("reset in the middle of traffic, access in the first cycle after it", errors_before);

    // Pool of 4096: timed takes and walks, collisions, sharers, deferral and splice
    pool_4096_cases();
    check_partition("pool 4096");
    reset_dut(256);
    retire_race();
    check_partition("pool 256");
    reset_dut(512);
    splice_under_takes();
    check_partition("pool 512");

    // Full pool
    reset_dut(NUM_PAGES);
    for (int t = 0; t < Tenants; t++) begin
      r[t] = 256 * (t % 4);
      l[t] = 400 * (1 + t % 4);
    end
    configure(r, l);
    errors_before = errors;
    exact_reserve = 1'b0;
    strict_lists = 1'b0;
    check_claims = 1'b1;
    gap_pct = 10;
    stall_pct = 10;
    clear_stats();
    random_traffic(4000, 300, 500, 1'b1);
    wait_idle();
    print_stats("pool 65536");
    check_counters("pool 65536 random");
    report("pool 65536: random traffic", errors_before);
    check_claims = 1'b0;
    gap_pct = 0;
    stall_pct = 0;
    check_partition("pool 65536");

    $display("tb_page_alloc: %0d checks, %0d errors, %0d cycles", checks, errors, cycle);
    if (errors != 0) begin
      $fatal(1, "FAIL: tb_page_alloc");
    end
    $display("PASS: tb_page_alloc");
    $finish;
  end

endmodule
