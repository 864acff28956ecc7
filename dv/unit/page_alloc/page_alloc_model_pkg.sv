// Page allocator reference model

package page_alloc_model_pkg;
  import yr_pkg::*;

  typedef enum int {
    PAGE_FREE,
    PAGE_TAKEN,
    PAGE_DEFERRED
  } page_state_e;

  class page_alloc_model;
    int pool;
    int reserve[NUM_TENANTS];
    int limit[NUM_TENANTS];
    bit live[NUM_TENANTS];
    page_state_e state[];
    int count[];
    int owner[];
    int used[NUM_TENANTS];
    int pending[NUM_TENANTS];
    int deferred_pages[NUM_TENANTS][$];
    int free_in_list[NUM_FREE_LISTS];
    int held;
    int retires[NUM_TENANTS];

    function new();
      state = new[NUM_PAGES];
      count = new[NUM_PAGES];
      owner = new[NUM_PAGES];
      clear(1);
    endfunction

    // Forget everything, as a reset does
    function void clear(int pool_pages);
      pool = pool_pages;
      held = 0;
      for (int p = 0; p < NUM_PAGES; p++) begin
        state[p] = PAGE_FREE;
        count[p] = 0;
        owner[p] = 0;
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        used[t] = 0;
        pending[t] = 0;
        deferred_pages[t].delete();
        retires[t] = 0;
      end
      for (int l = 0; l < NUM_FREE_LISTS; l++) begin
        free_in_list[l] = 0;
      end
      for (int p = 0; p < pool_pages; p++) begin
        free_in_list[p%NUM_FREE_LISTS]++;
      end
    endfunction

    // Grant rule: the limit, then every tenant's unused reserve against the unclaimed pages
    function status_e decide(int tenant, int pages);
      longint total_used;
      longint unclaimed;
      longint unused_reserve;
      total_used = 0;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        total_used += used[t];
      end
      if (used[tenant] + pages > limit[tenant]) begin
        return ST_QUOTA_EXCEEDED;
      end
      unclaimed = longint'(pool) - total_used - pages;
      unused_reserve = 0;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        longint after;
        after = used[t] + ((t == tenant) ? pages : 0);
        if (reserve[t] > after) begin
          unused_reserve += reserve[t] - after;
        end
      end
      if (unclaimed < unused_reserve) begin
        return ST_POOL_EMPTY;
      end
      return ST_OK;
    endfunction

    function void grant(int tenant, int pages);
      used[tenant] += pages;
      pending[tenant] += pages;
    endfunction

    function string give_back(int tenant, int pages);
      if (pages > pending[tenant]) begin
        return $sformatf("tenant %0d returns %0d pages but holds %0d reserved", tenant, pages,
                         pending[tenant]);
      end
      used[tenant] -= pages;
      pending[tenant] -= pages;
      return "";
    endfunction

    // List rule: the requested list, else the next one that has a free page
    function int expected_list(int list);
      for (int k = 0; k < NUM_FREE_LISTS; k++) begin
        int l;
        l = (list + k) % NUM_FREE_LISTS;
        if (free_in_list[l] > 0) begin
          return l;
        end
      end
      return -1;
    endfunction

    function string take(int tenant, int list, int page, bit check_list);
      int expected;
      if (pending[tenant] == 0) begin
        return $sformatf("tenant %0d took page %0d without a reservation", tenant, page);
      end
      if (page >= pool) begin
        return $sformatf("page %0d is outside the pool of %0d", page, pool);
      end
      if (state[page] != PAGE_FREE) begin
        return $sformatf("page %0d handed out while %s", page, state[page].name());
      end
      expected = expected_list(list);
      if (check_list && (expected != page % NUM_FREE_LISTS)) begin
        return $sformatf(
            "take on list %0d gave page %0d of list %0d, expected list %0d",
            list,
            page,
            page % NUM_FREE_LISTS,
            expected
        );
      end
      state[page] = PAGE_TAKEN;
      count[page] = 1;
      owner[page] = tenant;
      pending[tenant]--;
      free_in_list[page%NUM_FREE_LISTS]--;
      held++;
      return "";
    endfunction

    // Apply one count update; defer_known is 0 where the job state changed meanwhile
    function string update(count_op_e op, int page, count_rsp_t rsp, bit defer_known,
                           bit retired_since);
      int expected_count;
      bit overflow;
      bit released;
      bit deferred;
      string problem;
      expected_count = count[page];
      overflow = 0;
      released = 0;
      if (op == CNT_INC) begin
        if (count[page] == 255) begin
          overflow = 1;
        end else begin
          expected_count = count[page] + 1;
        end
      end else if (op == CNT_DEC) begin
        if (count[page] == 0) begin
          return $sformatf("stimulus decremented page %0d at zero", page);
        end
        expected_count = count[page] - 1;
        released = (expected_count == 0);
      end
      deferred = released && live[owner[page]];
      if (!defer_known && released) begin
        deferred = rsp.deferred;
      end
      problem = "";
      if ((rsp.page != page_t'(page)) || (int'(rsp.count) != expected_count) ||
          (int'(rsp.owner) != owner[page]) || (rsp.overflow != overflow) ||
          (rsp.released != released) || (rsp.deferred != deferred)) begin
        problem = $sformatf(
            "%s page %0d: got page %0d count %0d owner %0d ovf %0b rel %0b def %0b, expected count %0d owner %0d ovf %0b rel %0b def %0b",
            op.name(),
            page,
            rsp.page,
            rsp.count,
            rsp.owner,
            rsp.overflow,
            rsp.released,
            rsp.deferred,
            expected_count,
            owner[page],
            overflow,
            released,
            deferred
        );
      end
      count[page] = expected_count;
      if (released) begin
        if (deferred && !retired_since) begin
          state[page] = PAGE_DEFERRED;
          deferred_pages[owner[page]].push_back(page);
        end else begin
          release_page(page);
        end
      end
      return problem;
    endfunction

    function void release_page(int page);
      state[page] = PAGE_FREE;
      used[owner[page]]--;
      free_in_list[page%NUM_FREE_LISTS]++;
      held--;
    endfunction

    // A retiring job frees its tenant's deferred pages
    function void retire(int tenant);
      for (int k = 0; k < deferred_pages[tenant].size(); k++) begin
        release_page(deferred_pages[tenant][k]);
      end
      deferred_pages[tenant].delete();
      retires[tenant]++;
    endfunction

    function int free_pages();
      return pool - held;
    endfunction

    // The unclaimed pages must cover every tenant's unused reserve
    function bit reserves_covered(int used_now[NUM_TENANTS]);
      longint unclaimed;
      longint unused_reserve;
      unclaimed = pool;
      unused_reserve = 0;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        unclaimed -= used_now[t];
        if (reserve[t] > used_now[t]) begin
          unused_reserve += reserve[t] - used_now[t];
        end
      end
      return unclaimed >= unused_reserve;
    endfunction
  endclass

endpackage
