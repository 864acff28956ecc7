// Register block testbench

module tb_regs;
  import yr_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned HANDSHAKE_TIMEOUT = 200;
  localparam int unsigned RANDOM_OPS = 2000;

  // Scopes and access types, numbered as in the C table
  localparam int SCOPE_GLOBAL = 0;
  localparam int SCOPE_TENANT = 1;
  localparam int SCOPE_DOORBELL = 2;
  localparam int ACCESS_RW = 0;
  localparam int ACCESS_RO = 1;
  localparam int ACCESS_DOORBELL = 2;

  // Address map of the register table
  localparam int unsigned TENANT_BASE = 32'h0_1000;
  localparam int unsigned TENANT_STRIDE = 32'h100;
  localparam int unsigned DOORBELL_BASE = 32'h1_0000;
  localparam int unsigned DOORBELL_STRIDE = 32'h1000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [2:0] PROT_PRIVILEGED = 3'b001;

  import "DPI-C" function int hdr_reg_count();
  import "DPI-C" function string hdr_reg_name(input int i);
  import "DPI-C" function int hdr_reg_scope(input int i);
  import "DPI-C" function int unsigned hdr_reg_offset(input int i);
  import "DPI-C" function int unsigned hdr_reg_reset(input int i);
  import "DPI-C" function int unsigned hdr_reg_mask(input int i);
  import "DPI-C" function int hdr_reg_access(input int i);
  import "DPI-C" function int unsigned hdr_tenant(input int t);
  import "DPI-C" function int unsigned hdr_doorbell(input int t);
  import "DPI-C" function int unsigned hdr_value(
    input string name,
    output int found
  );

  logic clk_i = 1'b0;
  logic rst_ni;
  logic regs_rst_n;

  logic s_axil_awvalid_i;
  logic s_axil_awready_o;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i;
  logic [2:0] s_axil_awprot_i;
  logic s_axil_wvalid_i;
  logic s_axil_wready_o;
  logic [AXIL_DATA_W-1:0] s_axil_wdata_i;
  logic [AXIL_STRB_W-1:0] s_axil_wstrb_i;
  logic s_axil_bvalid_o;
  logic s_axil_bready_i;
  logic [1:0] s_axil_bresp_o;
  logic s_axil_arvalid_i;
  logic s_axil_arready_o;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i;
  logic [2:0] s_axil_arprot_i;
  logic s_axil_rvalid_o;
  logic s_axil_rready_i;
  logic [AXIL_DATA_W-1:0] s_axil_rdata_o;
  logic [1:0] s_axil_rresp_o;

  regs_cfg_t cfg_o;
  tenant_cfg_t [NUM_TENANTS-1:0] tenant_cfg_o;
  logic [NUM_TENANTS-1:0] sq_doorbell_o;
  logic [NUM_TENANTS-1:0] cq_doorbell_o;
  logic [NUM_TENANTS-1:0] clear_halt_o;
  ring_idx_t [NUM_TENANTS-1:0] sq_head_i;
  ring_idx_t [NUM_TENANTS-1:0] cq_tail_i;
  page_count_t [NUM_TENANTS-1:0] used_i;
  ring_status_t [NUM_TENANTS-1:0] ring_status_i;
  fault_seq_t [NUM_TENANTS-1:0] fault_seq_i;
  logic idle_i;
  reg_events_t events_i;
  logic busy_valid_i;
  tenant_t busy_tenant_i;
  logic alloc_hold_o;
  logic alloc_held_i;
  logic pool_restart_o;
  logic dbg_req_valid_o;
  page_t dbg_page_o;
  logic dbg_req_ready_i;
  logic dbg_rsp_valid_i;
  count_rsp_t dbg_rsp_i;

  // Release the block's reset two edges after rst_ni rises, as the engine's reset synchronizer
  // does. The stages start high, so that the first fall of rst_ni is a clean edge for the block
  // also when it starts from a random state.
  logic [1:0] sync_q = 2'b11;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sync_q <= 2'b00;
    else sync_q <= {sync_q[0], 1'b1};
  end

  assign regs_rst_n = sync_q[1];

  yr_regs dut (
      .clk_i(clk_i),
      .rst_ni(regs_rst_n),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i(s_axil_awaddr_i),
      .s_axil_awprot_i(s_axil_awprot_i),
      .s_axil_wvalid_i(s_axil_wvalid_i),
      .s_axil_wready_o(s_axil_wready_o),
      .s_axil_wdata_i(s_axil_wdata_i),
      .s_axil_wstrb_i(s_axil_wstrb_i),
      .s_axil_bvalid_o(s_axil_bvalid_o),
      .s_axil_bready_i(s_axil_bready_i),
      .s_axil_bresp_o(s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i(s_axil_araddr_i),
      .s_axil_arprot_i(s_axil_arprot_i),
      .s_axil_rvalid_o(s_axil_rvalid_o),
      .s_axil_rready_i(s_axil_rready_i),
      .s_axil_rdata_o(s_axil_rdata_o),
      .s_axil_rresp_o(s_axil_rresp_o),
      .cfg_o(cfg_o),
      .tenant_cfg_o(tenant_cfg_o),
      .sq_doorbell_o(sq_doorbell_o),
      .cq_doorbell_o(cq_doorbell_o),
      .clear_halt_o(clear_halt_o),
      .sq_head_i(sq_head_i),
      .cq_tail_i(cq_tail_i),
      .used_i(used_i),
      .ring_status_i(ring_status_i),
      .fault_seq_i(fault_seq_i),
      .idle_i(idle_i),
      .events_i(events_i),
      .busy_valid_i(busy_valid_i),
      .busy_tenant_i(busy_tenant_i),
      .alloc_hold_o(alloc_hold_o),
      .alloc_held_i(alloc_held_i),
      .pool_restart_o(pool_restart_o),
      .dbg_req_valid_o(dbg_req_valid_o),
      .dbg_page_o(dbg_page_o),
      .dbg_req_ready_i(dbg_req_ready_i),
      .dbg_rsp_valid_i(dbg_rsp_valid_i),
      .dbg_rsp_i(dbg_rsp_i)
  );

  always #5 clk_i = ~clk_i;

  // Bookkeeping
  int unsigned seed;
  int errors = 0;
  int test_errors = 0;
  int tests_passed = 0;
  int tests_failed = 0;
  string test_name;
  bit backpressure = 1'b0;
  int unsigned max_stall = 4;

  function automatic void fail(string msg);
    errors++;
    test_errors++;
    $error("%s: %s", test_name, msg);
  endfunction

  function automatic void begin_test(string name);
    test_name   = name;
    test_errors = 0;
    $display("RUN:  %s", name);
  endfunction

  function automatic void end_test();
    if (test_errors == 0) begin
      tests_passed++;
      $display("PASS: %s", test_name);
    end else begin
      tests_failed++;
      $display("FAIL: %s (%0d errors)", test_name, test_errors);
    end
  endfunction

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk_i);
    $fatal(1, "FAIL: watchdog expired in %s", test_name);
  end

  // Field positions of the register map
  localparam int unsigned CTRL_ENABLE = 'h1;
  localparam int unsigned STATUS_IDLE = 'h1;
  localparam int unsigned RING_CTRL_ENABLE = 'h1;
  localparam int unsigned RING_CTRL_CLEAR_HALT = 'h2;
  localparam int unsigned FLAG_BIT31 = 'h8000_0000;
  localparam int unsigned DBG_OWNER_SHIFT = 8;
  localparam int NUM_COUNTERS = 6;

  typedef struct {
    string name;
    int scope;
    int unsigned offset;
    int unsigned reset;
    int unsigned mask;
    int access;
  } reg_info_t;

  // Reference model, written from the register map
  class regs_model;
    reg_info_t regs[$];
    int index_of[string];
    int addr_index[int unsigned];
    int addr_tenant[int unsigned];
    string counter_names[NUM_COUNTERS];

    int unsigned value[64][NUM_TENANTS];
    int unsigned counter[NUM_COUNTERS];
    int unsigned array_cycles[NUM_TENANTS];
    bit dbg_pending;
    int unsigned dbg_info;
    int sq_pulses[NUM_TENANTS];
    int cq_pulses[NUM_TENANTS];
    int halt_pulses[NUM_TENANTS];
    int restart_pulses;

    // Inputs as the testbench drives them
    ring_idx_t sq_head[NUM_TENANTS];
    ring_idx_t cq_tail[NUM_TENANTS];
    page_count_t used[NUM_TENANTS];
    ring_status_t ring_status[NUM_TENANTS];
    fault_seq_t fault_seq[NUM_TENANTS];
    bit idle;

    function new();
      add("ID", SCOPE_GLOBAL, 'h000, 'h5944_5341, 'hffff_ffff, ACCESS_RO);
      add("VERSION", SCOPE_GLOBAL, 'h004, 'h0001_0000, 'hffff_ffff, ACCESS_RO);
      add("CTRL", SCOPE_GLOBAL, 'h008, 0, 'h1, ACCESS_RW);
      add("STATUS", SCOPE_GLOBAL, 'h00c, 1, 'h1, ACCESS_RO);
      add("POOL_BASE_LO", SCOPE_GLOBAL, 'h010, 0, 'hffff_e000, ACCESS_RW);
      add("POOL_BASE_HI", SCOPE_GLOBAL, 'h014, 0, 'hff, ACCESS_RW);
      add("POOL_PAGES", SCOPE_GLOBAL, 'h018, 65536, 'h1_ffff, ACCESS_RW);
      add("TABLE_BASE_LO", SCOPE_GLOBAL, 'h020, 0, 'hffff_f000, ACCESS_RW);
      add("TABLE_BASE_HI", SCOPE_GLOBAL, 'h024, 0, 'hff, ACCESS_RW);
      add("TABLE_SLOTS", SCOPE_GLOBAL, 'h028, 0, 'h7ff, ACCESS_RW);
      add("SOFTMAX_SCALE", SCOPE_GLOBAL, 'h030, 'h3db5_04f3, 'hffff_ffff, ACCESS_RW);
      add("QUANTUM", SCOPE_GLOBAL, 'h034, 256, 'hffff, ACCESS_RW);
      add("STINT", SCOPE_GLOBAL, 'h038, 1536, 'hffff, ACCESS_RW);
      add("FAULT_COUNT", SCOPE_GLOBAL, 'h040, 0, 'hffff_ffff, ACCESS_RO);
      add("CMD_COUNT", SCOPE_GLOBAL, 'h044, 0, 'hffff_ffff, ACCESS_RO);
      add("ERROR_COUNT", SCOPE_GLOBAL, 'h048, 0, 'hffff_ffff, ACCESS_RO);
      add("AXI_ERROR_COUNT", SCOPE_GLOBAL, 'h04c, 0, 'hffff_ffff, ACCESS_RO);
      add("SPILL_COUNT", SCOPE_GLOBAL, 'h050, 0, 'hffff_ffff, ACCESS_RO);
      add("FILL_COUNT", SCOPE_GLOBAL, 'h054, 0, 'hffff_ffff, ACCESS_RO);
      add("DBG_PAGE", SCOPE_GLOBAL, 'h060, 0, 'hffff, ACCESS_RW);
      add("DBG_PAGE_INFO", SCOPE_GLOBAL, 'h064, 0, 'h8000_0fff, ACCESS_RO);
      add("ATTR_OPERAND", SCOPE_GLOBAL, 'h070, 'h32, 'hff7, ACCESS_RW);
      add("ATTR_TABLE", SCOPE_GLOBAL, 'h074, 'h33, 'hff7, ACCESS_RW);
      add("ATTR_SAVE", SCOPE_GLOBAL, 'h078, 'h33, 'hff7, ACCESS_RW);
      add("ATTR_RING", SCOPE_GLOBAL, 'h07c, 'h33, 'hff7, ACCESS_RW);
      add("ATTR_CPL", SCOPE_GLOBAL, 'h080, 'h33, 'hff7, ACCESS_RW);
      add("ATTR_URGENT", SCOPE_GLOBAL, 'h084, 'h400, 'hf00, ACCESS_RW);
      add("SQ_BASE_LO", SCOPE_TENANT, 'h00, 0, 'hffff_ffc0, ACCESS_RW);
      add("SQ_BASE_HI", SCOPE_TENANT, 'h04, 0, 'hff, ACCESS_RW);
      add("SQ_SIZE", SCOPE_TENANT, 'h08, 0, 'h1fff, ACCESS_RW);
      add("SQ_HEAD", SCOPE_TENANT, 'h0c, 0, 'hfff, ACCESS_RO);
      add("SQ_TAIL", SCOPE_TENANT, 'h10, 0, 'hfff, ACCESS_RO);
      add("CQ_BASE_LO", SCOPE_TENANT, 'h14, 0, 'hffff_fff0, ACCESS_RW);
      add("CQ_BASE_HI", SCOPE_TENANT, 'h18, 0, 'hff, ACCESS_RW);
      add("CQ_SIZE", SCOPE_TENANT, 'h1c, 0, 'h1fff, ACCESS_RW);
      add("CQ_HEAD", SCOPE_TENANT, 'h20, 0, 'hfff, ACCESS_RO);
      add("CQ_TAIL", SCOPE_TENANT, 'h24, 0, 'hfff, ACCESS_RO);
      add("MSI_ADDR_LO", SCOPE_TENANT, 'h28, 0, 'hffff_fffc, ACCESS_RW);
      add("MSI_ADDR_HI", SCOPE_TENANT, 'h2c, 0, 'hff, ACCESS_RW);
      add("MSI_DATA", SCOPE_TENANT, 'h30, 0, 'hffff_ffff, ACCESS_RW);
      add("WEIGHT", SCOPE_TENANT, 'h34, 1, 'hff, ACCESS_RW);
      add("RESERVE", SCOPE_TENANT, 'h38, 0, 'h1_ffff, ACCESS_RW);
      add("LIMIT", SCOPE_TENANT, 'h3c, 0, 'h1_ffff, ACCESS_RW);
      add("USED", SCOPE_TENANT, 'h40, 0, 'h1_ffff, ACCESS_RO);
      add("SAVE_BASE_LO", SCOPE_TENANT, 'h44, 0, 'hffff_ff00, ACCESS_RW);
      add("SAVE_BASE_HI", SCOPE_TENANT, 'h48, 0, 'hff, ACCESS_RW);
      add("WIN_BASE_LO", SCOPE_TENANT, 'h4c, 0, 'hffff_ffff, ACCESS_RW);
      add("WIN_BASE_HI", SCOPE_TENANT, 'h50, 0, 'hff, ACCESS_RW);
      add("WIN_SIZE_LO", SCOPE_TENANT, 'h54, 0, 'hffff_ffff, ACCESS_RW);
      add("WIN_SIZE_HI", SCOPE_TENANT, 'h58, 0, 'hff, ACCESS_RW);
      add("RING_CTRL", SCOPE_TENANT, 'h5c, 0, 'h3, ACCESS_RW);
      add("RING_STATUS", SCOPE_TENANT, 'h60, 0, 'hf, ACCESS_RO);
      add("FAULT_SEQ", SCOPE_TENANT, 'h64, 0, 'h8000_01ff, ACCESS_RO);
      add("ARRAY_CYCLES", SCOPE_TENANT, 'h68, 0, 'hffff_ffff, ACCESS_RO);
      add("DB_SQ_TAIL", SCOPE_DOORBELL, 'h0, 0, 'hfff, ACCESS_DOORBELL);
      add("DB_CQ_HEAD", SCOPE_DOORBELL, 'h4, 0, 'hfff, ACCESS_DOORBELL);
      counter_names = '{
          "FAULT_COUNT",
          "CMD_COUNT",
          "ERROR_COUNT",
          "AXI_ERROR_COUNT",
          "SPILL_COUNT",
          "FILL_COUNT"
      };

      // Map every word address
      foreach (regs[i]) begin
        for (int t = 0; t < tenants_of(i); t++) begin
          int unsigned word = addr(regs[i].name, t);
          if (addr_index.exists(word)) $fatal(1, "FAIL: two registers at %h", word);
          addr_index[word]  = i;
          addr_tenant[word] = t;
        end
      end
      reset();
    endfunction

    function void add(string name, int scope, int unsigned offset, int unsigned reset_value,
                      int unsigned mask, int access);
      reg_info_t info;
      info.name = name;
      info.scope = scope;
      info.offset = offset;
      info.reset = reset_value;
      info.mask = mask;
      info.access = access;
      index_of[name] = regs.size();
      regs.push_back(info);
    endfunction

    function int tenants_of(int i);
      return regs[i].scope == SCOPE_GLOBAL ? 1 : NUM_TENANTS;
    endfunction

    function int unsigned addr(string name, int t = 0);
      reg_info_t info = regs[index_of[name]];
      case (info.scope)
        SCOPE_TENANT: return TENANT_BASE + TENANT_STRIDE * t + info.offset;
        SCOPE_DOORBELL: return DOORBELL_BASE + DOORBELL_STRIDE * t + info.offset;
        default: return info.offset;
      endcase
    endfunction

    function bit lookup(int unsigned byte_addr, output int index, output int tenant);
      int unsigned word = byte_addr & ~32'h3;
      index  = -1;
      tenant = 0;
      if (!addr_index.exists(word)) return 1'b0;
      index  = addr_index[word];
      tenant = addr_tenant[word];
      return 1'b1;
    endfunction

    function string describe(int unsigned byte_addr);
      int index;
      int t;
      if (!lookup(byte_addr, index, t)) return $sformatf("unmapped %05h", byte_addr);
      if (regs[index].scope == SCOPE_GLOBAL) return regs[index].name;
      return $sformatf("%s[%0d]", regs[index].name, t);
    endfunction

    function int unsigned get(string name, int t = 0);
      int index = index_of[name];
      return value[index][regs[index].scope==SCOPE_GLOBAL?0 : t];
    endfunction

    function void set(string name, int t, int unsigned new_value);
      int index = index_of[name];
      value[index][regs[index].scope==SCOPE_GLOBAL?0 : t] = new_value;
    endfunction

    function void reset();
      foreach (regs[i]) begin
        for (int t = 0; t < tenants_of(i); t++) set(regs[i].name, t, regs[i].reset);
      end
      foreach (counter[i]) counter[i] = 0;
      foreach (array_cycles[t]) array_cycles[t] = 0;
      dbg_pending = 1'b0;
      dbg_info = 0;
    endfunction

    function int unsigned reserve_sum();
      int unsigned sum = 0;
      for (int t = 0; t < NUM_TENANTS; t++) sum += get("RESERVE", t);
      return sum;
    endfunction

    // Pages the tenants hold or keep available, each its larger of USED and RESERVE, with
    // tenant t's reserve taken as the value given
    function longint claim_sum(int t, int unsigned reserve_value);
      longint sum = 0;
      for (int u = 0; u < NUM_TENANTS; u++) begin
        longint held = used[u];
        longint kept = u == t ? reserve_value : get("RESERVE", u);
        sum += held > kept ? held : kept;
      end
      return sum;
    endfunction

    function bit pages_charged();
      for (int u = 0; u < NUM_TENANTS; u++) begin
        if (used[u] != 0) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit is_ring_size(int unsigned size);
      return size == 0 || (size >= 2 && size <= 4096 && $onehot(size));
    endfunction

    // Apply a write and tell whether the map accepts it
    function bit write(int unsigned byte_addr, int unsigned data, logic [3:0] strb,
                       logic [2:0] prot = PROT_PRIVILEGED);
      int index;
      int t;
      string name;
      bit ok;
      bit enabled;
      bit ring_on;

      if (!lookup(byte_addr, index, t)) return 1'b0;
      if (strb != 4'hf) return 1'b0;
      if (!prot[0] && regs[index].scope != SCOPE_DOORBELL) return 1'b0;
      if (regs[index].access == ACCESS_RO) return 1'b0;
      name = regs[index].name;
      enabled = (get("CTRL") & CTRL_ENABLE) != 0;
      ring_on = (get("RING_CTRL", t) & RING_CTRL_ENABLE) != 0;

      case (name)
        "CTRL": ok = data <= 1;
        "POOL_BASE_LO": ok = !enabled && data % 8192 == 0;
        "POOL_BASE_HI": ok = !enabled && data <= 255;
        "POOL_PAGES": begin
          ok = !enabled && data >= 1 && data <= 65536 && data >= reserve_sum() &&
              (data >= get("POOL_PAGES") || !pages_charged());
        end
        "TABLE_BASE_LO": ok = !enabled && data % 4096 == 0;
        "TABLE_BASE_HI": ok = !enabled && data <= 255;
        "TABLE_SLOTS": ok = !enabled && data <= 1024;
        "SOFTMAX_SCALE": ok = ((data >> 23) & 'hff) != 'hff;
        "QUANTUM": ok = data >= 1 && data <= 65535;
        "STINT": ok = data <= 65535;
        "ATTR_OPERAND", "ATTR_TABLE", "ATTR_SAVE", "ATTR_RING", "ATTR_CPL": begin
          ok = (data & ~32'h0000_0ff7) == 0;
        end
        "ATTR_URGENT": ok = (data & ~32'h0000_0f00) == 0;
        "DBG_PAGE": ok = !dbg_pending && data < get("POOL_PAGES");
        "SQ_BASE_LO": ok = !ring_on && data % 64 == 0;
        "SQ_BASE_HI": ok = !ring_on && data <= 255;
        "SQ_SIZE": ok = !ring_on && is_ring_size(data);
        "CQ_BASE_LO": ok = !ring_on && data % 16 == 0;
        "CQ_BASE_HI": ok = !ring_on && data <= 255;
        "CQ_SIZE": ok = !ring_on && is_ring_size(data);
        "MSI_ADDR_LO": ok = data % 4 == 0;
        "MSI_ADDR_HI": ok = data <= 255;
        "MSI_DATA": ok = 1'b1;
        "WEIGHT": ok = data >= 1 && data <= 255;
        "RESERVE": begin
          ok = data <= get("LIMIT", t) &&
              reserve_sum() - get("RESERVE", t) + data <= get("POOL_PAGES") &&
              claim_sum(t, data) <= longint'(get("POOL_PAGES"));
        end
        "LIMIT": ok = data >= get("RESERVE", t) && data <= 65536;
        "SAVE_BASE_LO": ok = data % 256 == 0;
        "SAVE_BASE_HI": ok = data <= 255;
        "WIN_BASE_LO", "WIN_SIZE_LO": ok = 1'b1;
        "WIN_BASE_HI", "WIN_SIZE_HI": ok = data <= 255;
        "RING_CTRL": begin
          ok = data <= 3 && ((data & RING_CTRL_ENABLE) == 0 ||
                             (get("SQ_SIZE", t) != 0 && get("CQ_SIZE", t) != 0));
        end
        "DB_SQ_TAIL": ok = data < get("SQ_SIZE", t);
        "DB_CQ_HEAD": ok = data < get("CQ_SIZE", t);
        default: ok = 1'b0;
      endcase
      if (!ok) return 1'b0;

      case (name)
        "SQ_SIZE": begin
          if (data != get("SQ_SIZE", t)) set("SQ_TAIL", t, 0);
          set("SQ_SIZE", t, data);
        end
        "CQ_SIZE": begin
          if (data != get("CQ_SIZE", t)) set("CQ_HEAD", t, 0);
          set("CQ_SIZE", t, data);
        end
        "RING_CTRL": begin
          set("RING_CTRL", t, data & RING_CTRL_ENABLE);
          if ((data & RING_CTRL_CLEAR_HALT) != 0) halt_pulses[t]++;
        end
        "DB_SQ_TAIL": begin
          set("SQ_TAIL", t, data);
          sq_pulses[t]++;
        end
        "DB_CQ_HEAD": begin
          set("CQ_HEAD", t, data);
          cq_pulses[t]++;
        end
        "DBG_PAGE": begin
          set("DBG_PAGE", 0, data);
          dbg_pending = 1'b1;
          dbg_info = 0;
        end
        "POOL_PAGES": begin
          set("POOL_PAGES", 0, data);
          if (!pages_charged()) restart_pulses++;
        end
        default: set(name, t, data);
      endcase
      return 1'b1;
    endfunction

    // Expected read data, and whether the address is mapped
    function bit read(int unsigned byte_addr, output int unsigned data,
                      input logic [2:0] prot = PROT_PRIVILEGED);
      int index;
      int t;
      string name;

      data = 0;
      if (!lookup(byte_addr, index, t)) return 1'b0;
      if (!prot[0] && regs[index].scope != SCOPE_DOORBELL) return 1'b0;
      name = regs[index].name;
      case (name)
        "ID", "VERSION": data = regs[index].reset;
        "STATUS": data = idle ? STATUS_IDLE : 0;
        "SQ_HEAD": data = sq_head[t];
        "CQ_TAIL": data = cq_tail[t];
        "USED": data = used[t];
        "RING_STATUS": begin
          data = {
            ring_status[t].msi_error,
            ring_status[t].cpl_error,
            ring_status[t].desc_error,
            ring_status[t].halted
          };
        end
        "FAULT_SEQ": data = (fault_seq[t].valid ? FLAG_BIT31 : 0) | fault_seq[t].seq;
        "DBG_PAGE_INFO": data = dbg_info;
        "ARRAY_CYCLES": data = array_cycles[t];
        "DB_SQ_TAIL": data = get("SQ_TAIL", t);
        "DB_CQ_HEAD": data = get("CQ_HEAD", t);
        default: begin
          data = get(name, t);
          foreach (counter_names[i]) begin
            if (name == counter_names[i]) data = counter[i];
          end
        end
      endcase
      return 1'b1;
    endfunction

    function logic [AXI_ADDR_W-1:0] base(string prefix, int t = 0);
      return {get({prefix, "_HI"}, t) & 32'hff, get({prefix, "_LO"}, t)};
    endfunction

    function regs_cfg_t cfg();
      regs_cfg_t c;
      c.enable = (get("CTRL") & CTRL_ENABLE) != 0;
      c.pool_base = base("POOL_BASE");
      c.pool_pages = page_count_t'(get("POOL_PAGES"));
      c.table_base = base("TABLE_BASE");
      c.table_slots = TABLE_SLOTS_W'(get("TABLE_SLOTS"));
      c.softmax_scale = get("SOFTMAX_SCALE");
      c.quantum = QUANTUM_W'(get("QUANTUM"));
      c.stint = STINT_W'(get("STINT"));
      c.attr.kind[ACCESS_OPERAND] = attr_fields(get("ATTR_OPERAND"));
      c.attr.kind[ACCESS_TABLE] = attr_fields(get("ATTR_TABLE"));
      c.attr.kind[ACCESS_SAVE] = attr_fields(get("ATTR_SAVE"));
      c.attr.kind[ACCESS_RING] = attr_fields(get("ATTR_RING"));
      c.attr.kind[ACCESS_CPL] = attr_fields(get("ATTR_CPL"));
      c.attr.urgent_qos = AXI_QOS_W'(get("ATTR_URGENT") >> 8);
      return c;
    endfunction

    // PROT in bits 2:0, CACHE in bits 7:4, QOS in bits 11:8
    function axi_attr_t attr_fields(int unsigned data);
      axi_attr_t a;
      a.prot  = AXI_PROT_W'(data);
      a.cache = AXI_CACHE_W'(data >> 4);
      a.qos   = AXI_QOS_W'(data >> 8);
      return a;
    endfunction

    function tenant_cfg_t tenant(int t);
      tenant_cfg_t c;
      c.ring_enable = (get("RING_CTRL", t) & RING_CTRL_ENABLE) != 0;
      c.sq_base = base("SQ_BASE", t);
      c.sq_size = ring_size_t'(get("SQ_SIZE", t));
      c.sq_tail = ring_idx_t'(get("SQ_TAIL", t));
      c.cq_base = base("CQ_BASE", t);
      c.cq_size = ring_size_t'(get("CQ_SIZE", t));
      c.cq_head = ring_idx_t'(get("CQ_HEAD", t));
      c.msi_addr = base("MSI_ADDR", t);
      c.msi_data = get("MSI_DATA", t);
      c.weight = WEIGHT_W'(get("WEIGHT", t));
      c.reserve = page_count_t'(get("RESERVE", t));
      c.limit = page_count_t'(get("LIMIT", t));
      c.save_base = base("SAVE_BASE", t);
      c.win_base = base("WIN_BASE", t);
      c.win_size = base("WIN_SIZE", t);
      return c;
    endfunction

    // Compare the outputs with the model, empty when they agree
    function string compare(regs_cfg_t cfg_seen, tenant_cfg_t [NUM_TENANTS-1:0] tenant_seen,
                            int sq_seen[NUM_TENANTS], int cq_seen[NUM_TENANTS],
                            int halt_seen[NUM_TENANTS]);
      regs_cfg_t cfg_exp = cfg();
      if (cfg_seen !== cfg_exp) return $sformatf("cfg_o %h, expected %h", cfg_seen, cfg_exp);
      for (int t = 0; t < NUM_TENANTS; t++) begin
        tenant_cfg_t tenant_exp = tenant(t);
        if (tenant_seen[t] !== tenant_exp) begin
          return $sformatf("tenant_cfg_o[%0d] %h, expected %h", t, tenant_seen[t], tenant_exp);
        end
        if (sq_seen[t] != sq_pulses[t] || cq_seen[t] != cq_pulses[t] ||
            halt_seen[t] != halt_pulses[t]) begin
          return $sformatf(
              "tenant %0d pulses sq %0d cq %0d halt %0d, expected %0d %0d %0d",
              t,
              sq_seen[t],
              cq_seen[t],
              halt_seen[t],
              sq_pulses[t],
              cq_pulses[t],
              halt_pulses[t]
          );
        end
      end
      return "";
    endfunction

    function int unsigned pick(int unsigned low, int unsigned high);
      return high <= low ? low : $urandom_range(high, low);
    endfunction

    // A value that the rules accept in the present state
    function int unsigned legal_value(string name, int t);
      int unsigned data = $urandom();
      case (name)
        "CTRL": return pick(0, 1);
        "POOL_BASE_LO": return data & ~32'h1fff;
        "TABLE_BASE_LO": return data & ~32'hfff;
        "SQ_BASE_LO": return data & ~32'h3f;
        "CQ_BASE_LO": return data & ~32'hf;
        "MSI_ADDR_LO": return data & ~32'h3;
        "SAVE_BASE_LO": return data & ~32'hff;
        "POOL_BASE_HI", "TABLE_BASE_HI", "SQ_BASE_HI", "CQ_BASE_HI", "MSI_ADDR_HI",
            "SAVE_BASE_HI", "WIN_BASE_HI", "WIN_SIZE_HI":
        return data & 'hff;
        "POOL_PAGES": begin
          int unsigned least = reserve_sum() > 1 ? reserve_sum() : 1;
          if (pages_charged() && get("POOL_PAGES") > least) least = get("POOL_PAGES");
          return pick(least, 65536);
        end
        "TABLE_SLOTS": return pick(0, 1024);
        "SOFTMAX_SCALE": return ((data >> 23) & 'hff) == 'hff ? data & ~32'h4000_0000 : data;
        "QUANTUM": return pick(1, 65535);
        "STINT": return pick(0, 65535);
        "ATTR_OPERAND", "ATTR_TABLE", "ATTR_SAVE", "ATTR_RING", "ATTR_CPL": return data & 'hff7;
        "ATTR_URGENT": return data & 'hf00;
        "DBG_PAGE": return pick(0, get("POOL_PAGES") - 1);
        "SQ_SIZE", "CQ_SIZE": return $urandom_range(0, 5) == 0 ? 0 : 1 << pick(1, 12);
        "WEIGHT": return pick(1, 255);
        "RESERVE": begin
          int unsigned room = get("POOL_PAGES") - (reserve_sum() - get("RESERVE", t));
          int unsigned limit = get("LIMIT", t);
          longint others = claim_sum(t, 0) - (used[t] > 0 ? used[t] : 0);
          longint free_room = longint'(get("POOL_PAGES")) - others;
          // No value is legal while the tenant's own pages leave no room
          if (free_room < longint'(used[t])) return get("RESERVE", t);
          if (free_room < longint'(room)) room = int'(free_room);
          return pick(0, room < limit ? room : limit);
        end
        "LIMIT": return pick(get("RESERVE", t), 65536);
        "RING_CTRL": begin
          bit can_enable = get("SQ_SIZE", t) != 0 && get("CQ_SIZE", t) != 0;
          return (can_enable ? pick(0, 1) : 0) | (pick(0, 1) << 1);
        end
        "DB_SQ_TAIL": return get("SQ_SIZE", t) == 0 ? 0 : pick(0, get("SQ_SIZE", t) - 1);
        "DB_CQ_HEAD": return get("CQ_SIZE", t) == 0 ? 0 : pick(0, get("CQ_SIZE", t) - 1);
        default: return data;
      endcase
    endfunction

    // A value near the edges of the rules
    function int unsigned edge_value(string name, int t);
      int unsigned data = legal_value(name, t);
      case ($urandom_range(
          0, 7
      ))
        0: return 0;
        1: return 1;
        2: return 32'hffff_ffff;
        3: return data + 1;
        4: return data - 1;
        5: return data ^ (1 << $urandom_range(0, 31));
        6: return 1 << $urandom_range(0, 17);
        default: return $urandom();
      endcase
    endfunction
  endclass

  regs_model model;

  // Pulse and reset monitors
  int sq_pulses[NUM_TENANTS];
  int cq_pulses[NUM_TENANTS];
  int halt_pulses[NUM_TENANTS];
  ring_idx_t sq_tail_at_pulse[NUM_TENANTS];
  ring_idx_t cq_head_at_pulse[NUM_TENANTS];

  always @(negedge clk_i) begin
    if (rst_ni) begin
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (sq_doorbell_o[t]) begin
          sq_pulses[t]++;
          sq_tail_at_pulse[t] = tenant_cfg_o[t].sq_tail;
        end
        if (cq_doorbell_o[t]) begin
          cq_pulses[t]++;
          cq_head_at_pulse[t] = tenant_cfg_o[t].cq_head;
        end
        if (clear_halt_o[t]) halt_pulses[t]++;
      end
    end
  end

  // No transfer while the reset input or the synchronized reset is low
  int reset_edges = 0;
  int sync_edges = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) reset_edges++;
    if (rst_ni && !regs_rst_n) sync_edges++;
    if (!rst_ni || !regs_rst_n) begin
      if (s_axil_awready_o !== 1'b0 || s_axil_wready_o !== 1'b0 || s_axil_arready_o !== 1'b0 ||
          s_axil_bvalid_o !== 1'b0 || s_axil_rvalid_o !== 1'b0 || dbg_req_valid_o !== 1'b0 ||
          sq_doorbell_o !== '0 || cq_doorbell_o !== '0 || clear_halt_o !== '0) begin
        fail($sformatf(
             "a ready, valid or pulse is not low %s",
             rst_ni ? "in the synchronizer cycles" : "in reset"
             ));
      end
    end
  end

  // Page allocator stand-in for the hold of a POOL_PAGES or RESERVE check. It answers after a
  // few cycles, as a reservation decision under way would delay it, and checks that a new pool
  // size or reserve appears only once it has answered, and while the hold is still up.
  int held_delay = 0;
  int held_max = 5;
  bit held_seen = 1'b0;
  int holds_answered = 0;
  int restart_pulses = 0;
  page_count_t pool_seen;
  page_count_t reserve_seen[NUM_TENANTS];

  always @(negedge clk_i) begin
    bit changed;
    if (!regs_rst_n) begin
      alloc_held_i = 1'b0;
      held_seen = 1'b0;
    end else begin
      if (!alloc_hold_o) begin
        alloc_held_i = 1'b0;
        held_seen = 1'b0;
        held_delay = $urandom_range(0, held_max);
      end else if (held_delay == 0) begin
        if (!alloc_held_i) holds_answered++;
        alloc_held_i = 1'b1;
      end else begin
        held_delay--;
      end
      changed = cfg_o.pool_pages != pool_seen;
      for (int t = 0; t < NUM_TENANTS; t++) begin
        changed |= tenant_cfg_o[t].reserve != reserve_seen[t];
      end
      if ((changed || pool_restart_o) && !(alloc_hold_o && held_seen)) begin
        fail("POOL_PAGES or RESERVE changed, or a restart pulsed, without the allocator held");
      end
      if (pool_restart_o) restart_pulses++;
      held_seen = held_seen || (alloc_hold_o && alloc_held_i);
    end
    pool_seen = cfg_o.pool_pages;
    for (int t = 0; t < NUM_TENANTS; t++) reserve_seen[t] = tenant_cfg_o[t].reserve;
  end

  // Page allocator stand-in for DBG_PAGE reads
  bit dbg_hold = 1'b0;
  int dbg_phase = 0;
  int dbg_wait = 0;
  int dbg_requests = 0;
  page_t dbg_seen_page;

  function automatic count_t dbg_count_of(page_t page);
    return count_t'(page * 7 + 3);
  endfunction

  function automatic tenant_t dbg_owner_of(page_t page);
    return tenant_t'(page >> 5);
  endfunction

  always @(negedge clk_i) begin
    dbg_rsp_valid_i = 1'b0;
    dbg_rsp_i = '0;
    if (!rst_ni) begin
      dbg_phase = 0;
      dbg_req_ready_i = 1'b0;
    end else begin
      case (dbg_phase)
        0: begin
          if (dbg_req_valid_o && !dbg_hold) begin
            dbg_seen_page = dbg_page_o;
            dbg_wait = $urandom_range(0, 4);
            dbg_phase = 1;
          end
        end
        1: begin
          if (!dbg_req_valid_o || dbg_page_o != dbg_seen_page) begin
            fail("debug request dropped or changed before it was accepted");
          end
          if (dbg_wait == 0) begin
            dbg_req_ready_i = 1'b1;
            dbg_phase = 2;
          end else begin
            dbg_wait--;
          end
        end
        2: begin
          dbg_req_ready_i = 1'b0;
          dbg_requests++;
          if (dbg_req_valid_o) fail("debug request still valid after it was accepted");
          dbg_wait  = $urandom_range(0, 6);
          dbg_phase = 3;
        end
        default: begin
          if (dbg_wait == 0) begin
            dbg_rsp_valid_i = 1'b1;
            dbg_rsp_i.page = dbg_seen_page;
            dbg_rsp_i.count = dbg_count_of(dbg_seen_page);
            dbg_rsp_i.owner = dbg_owner_of(dbg_seen_page);
            model.dbg_info = FLAG_BIT31 | (int'(dbg_owner_of(dbg_seen_page)) << DBG_OWNER_SHIFT) |
                int'(dbg_count_of(dbg_seen_page));
            model.dbg_pending = 1'b0;
            dbg_phase = 0;
          end else begin
            dbg_wait--;
          end
        end
      endcase
    end
  end

  // Drivers, checks and tests
  class regs_bench;
    // Bus drivers, called and returning at a falling edge
    task automatic idle_cycles(int n);
      repeat (n) @(negedge clk_i);
    endtask

    // A privileged protection with random secure and instruction bits, or now and then an
    // unprivileged one when the test asks for it
    int unprivileged_percent = 0;

    function automatic logic [2:0] pick_prot();
      return {2'($urandom()), $urandom_range(0, 99) >= unprivileged_percent};
    endfunction

    task automatic send_aw(int unsigned addr, logic [2:0] prot = PROT_PRIVILEGED);
      int n = 0;
      s_axil_awvalid_i = 1'b1;
      s_axil_awaddr_i  = addr[AXIL_ADDR_W-1:0];
      s_axil_awprot_i  = prot;
      while (!s_axil_awready_o) begin
        @(negedge clk_i);
        if (++n > HANDSHAKE_TIMEOUT) $fatal(1, "FAIL: %s: AW not accepted", test_name);
      end
      @(negedge clk_i);
      s_axil_awvalid_i = 1'b0;
      s_axil_awaddr_i  = AXIL_ADDR_W'($urandom());
      s_axil_awprot_i  = 3'($urandom());
    endtask

    task automatic send_w(int unsigned data, logic [3:0] strb);
      int n = 0;
      s_axil_wvalid_i = 1'b1;
      s_axil_wdata_i  = data;
      s_axil_wstrb_i  = strb;
      while (!s_axil_wready_o) begin
        @(negedge clk_i);
        if (++n > HANDSHAKE_TIMEOUT) $fatal(1, "FAIL: %s: W not accepted", test_name);
      end
      @(negedge clk_i);
      s_axil_wvalid_i = 1'b0;
      s_axil_wdata_i  = $urandom();
      s_axil_wstrb_i  = 4'($urandom());
    endtask

    task automatic send_ar(int unsigned addr, logic [2:0] prot = PROT_PRIVILEGED);
      int n = 0;
      s_axil_arvalid_i = 1'b1;
      s_axil_araddr_i  = addr[AXIL_ADDR_W-1:0];
      s_axil_arprot_i  = prot;
      while (!s_axil_arready_o) begin
        @(negedge clk_i);
        if (++n > HANDSHAKE_TIMEOUT) $fatal(1, "FAIL: %s: AR not accepted", test_name);
      end
      @(negedge clk_i);
      s_axil_arvalid_i = 1'b0;
      s_axil_araddr_i  = AXIL_ADDR_W'($urandom());
      s_axil_arprot_i  = 3'($urandom());
    endtask

    function automatic int unsigned stall();
      return backpressure ? $urandom_range(0, max_stall) : 0;
    endfunction

    task automatic get_b(output logic [1:0] resp);
      int n = 0;
      int delay = stall();
      bit early = backpressure && $urandom_range(0, 3) == 0;
      s_axil_bready_i = early;
      while (!s_axil_bvalid_o) begin
        @(negedge clk_i);
        if (++n > HANDSHAKE_TIMEOUT) $fatal(1, "FAIL: %s: no B response", test_name);
      end
      resp = s_axil_bresp_o;
      if (!early) begin
        repeat (delay) begin
          @(negedge clk_i);
          if (!s_axil_bvalid_o || s_axil_bresp_o != resp) fail("B changed while stalled");
        end
        s_axil_bready_i = 1'b1;
      end
      @(negedge clk_i);
      s_axil_bready_i = 1'b0;
      if (s_axil_bvalid_o) fail("second B response");
    endtask

    task automatic get_r(output int unsigned data, output logic [1:0] resp);
      int n = 0;
      int delay = stall();
      bit early = backpressure && $urandom_range(0, 3) == 0;
      s_axil_rready_i = early;
      while (!s_axil_rvalid_o) begin
        @(negedge clk_i);
        if (++n > HANDSHAKE_TIMEOUT) $fatal(1, "FAIL: %s: no R response", test_name);
      end
      data = s_axil_rdata_o;
      resp = s_axil_rresp_o;
      if (!early) begin
        repeat (delay) begin
          @(negedge clk_i);
          if (!s_axil_rvalid_o || s_axil_rdata_o != data || s_axil_rresp_o != resp) begin
            fail("R changed while stalled");
          end
        end
        s_axil_rready_i = 1'b1;
      end
      @(negedge clk_i);
      s_axil_rready_i = 1'b0;
      if (s_axil_rvalid_o) fail("second R response");
    endtask

    // Write orders: 0 AW with W, 1 AW first, 2 W first
    task automatic bus_write(int unsigned addr, int unsigned data, logic [3:0] strb, int order,
                             int gap, output logic [1:0] resp,
                             input logic [2:0] prot = PROT_PRIVILEGED);
      fork
        begin
          if (order == 2) idle_cycles(gap);
          send_aw(addr, prot);
        end
        begin
          if (order == 1) idle_cycles(gap);
          send_w(data, strb);
        end
      join
      get_b(resp);
    endtask

    task automatic bus_read(int unsigned addr, output int unsigned data, output logic [1:0] resp,
                            input logic [2:0] prot = PROT_PRIVILEGED);
      send_ar(addr, prot);
      get_r(data, resp);
    endtask

    // Check against the model
    function automatic void check_outputs(string what);
      string msg = model.compare(cfg_o, tenant_cfg_o, sq_pulses, cq_pulses, halt_pulses);
      if (msg != "") fail($sformatf("%s: %s", what, msg));
      if (restart_pulses != model.restart_pulses) begin
        fail($sformatf("%s: %0d allocator restarts, expected %0d", what, restart_pulses,
                       model.restart_pulses));
      end
    endfunction

    int writes_ok = 0;
    int writes_refused = 0;

    task automatic check_write(int unsigned addr, int unsigned data, logic [3:0] strb = 4'hf,
                               int order = -1, int gap = -1, int prot = -1);
      logic [1:0] resp;
      logic [2:0] prot_bits;
      bit ok;
      if (order < 0) order = $urandom_range(0, 2);
      if (gap < 0) gap = $urandom_range(0, 3);
      prot_bits = prot < 0 ? pick_prot() : 3'(prot);
      ok = model.write(addr, data, strb, prot_bits);
      bus_write(addr, data, strb, order, gap, resp, prot_bits);
      if (resp != (ok ? OKAY : SLVERR)) begin
        fail($sformatf(
             "write %s = %h strb %h prot %0d: resp %0d, expected %0d",
             model.describe(
                 addr
             ),
             data,
             strb,
             prot_bits,
             resp,
             ok ? OKAY : SLVERR
             ));
      end
      if (ok) writes_ok++;
      else writes_refused++;
      check_outputs($sformatf("after write %s = %h", model.describe(addr), data));
    endtask

    task automatic check_read(int unsigned addr, int prot = -1);
      int unsigned data;
      int unsigned expected;
      logic [1:0] resp;
      logic [2:0] prot_bits = prot < 0 ? pick_prot() : 3'(prot);
      bit mapped = model.read(addr, expected, prot_bits);
      bus_read(addr, data, resp, prot_bits);
      if (resp != (mapped ? OKAY : SLVERR) || data != expected) begin
        fail($sformatf(
             "read %s prot %0d: %h resp %0d, expected %h resp %0d",
             model.describe(
                 addr
             ),
             prot_bits,
             data,
             resp,
             expected,
             mapped ? OKAY : SLVERR
             ));
      end
    endtask

    // Writes that the model must accept, or refuse, before the bus sees them
    task automatic expect_write(string name, int t, int unsigned value, bit legal,
                                logic [3:0] strb = 4'hf);
      int unsigned addr = model.addr(name, t);
      int unsigned previous;
      bit mapped = model.read(addr, previous);
      bit ok;
      logic [1:0] resp;
      ok = model.write(addr, value, strb);
      if (ok != legal) fail($sformatf("model gives %0d for %s = %h", ok, name, value));
      bus_write(addr, value, strb, $urandom_range(0, 2), $urandom_range(0, 2), resp);
      if (resp != (legal ? OKAY : SLVERR)) begin
        fail($sformatf(
             "write %s[%0d] = %h strb %h: resp %0d, expected %0d",
             name,
             t,
             value,
             strb,
             resp,
             legal ? OKAY : SLVERR
             ));
      end
      check_outputs($sformatf("after write %s = %h", name, value));
      if (!legal && mapped) check_read(addr);
    endtask

    // Drive the status inputs and tell the model
    function automatic void mirror_inputs();
      for (int t = 0; t < NUM_TENANTS; t++) begin
        model.sq_head[t] = sq_head_i[t];
        model.cq_tail[t] = cq_tail_i[t];
        model.used[t] = used_i[t];
        model.ring_status[t] = ring_status_i[t];
        model.fault_seq[t] = fault_seq_i[t];
      end
      model.idle = idle_i;
    endfunction

    function automatic void set_inputs_reset();
      sq_head_i = '0;
      cq_tail_i = '0;
      used_i = '0;
      ring_status_i = '0;
      fault_seq_i = '0;
      idle_i = 1'b1;
      events_i = '0;
      busy_valid_i = 1'b0;
      busy_tenant_i = '0;
      mirror_inputs();
    endfunction

    function automatic void randomize_inputs();
      for (int t = 0; t < NUM_TENANTS; t++) begin
        sq_head_i[t] = ring_idx_t'($urandom());
        cq_tail_i[t] = ring_idx_t'($urandom());
        used_i[t] = page_count_t'($urandom_range(0, 65536));
        ring_status_i[t] = ring_status_t'($urandom());
        fault_seq_i[t] = fault_seq_t'($urandom());
      end
      idle_i = 1'($urandom());
      mirror_inputs();
    endfunction

    task automatic apply_reset(int cycles);
      rst_ni = 1'b0;
      s_axil_awvalid_i = 1'b0;
      s_axil_wvalid_i = 1'b0;
      s_axil_arvalid_i = 1'b0;
      s_axil_bready_i = 1'b0;
      s_axil_rready_i = 1'b0;
      events_i = '0;
      busy_valid_i = 1'b0;
      idle_cycles(cycles);
      rst_ni = 1'b1;
      model.reset();
    endtask

    // Pulse events for a few cycles and count them in the model
    task automatic pulse_events(int cycles);
      for (int c = 0; c < cycles; c++) begin
        events_i = reg_events_t'($urandom());
        if ($urandom_range(0, 3) == 0) events_i = '0;
        count_events();
        busy_valid_i  = 1'($urandom());
        busy_tenant_i = tenant_t'($urandom());
        if (busy_valid_i) model.array_cycles[busy_tenant_i]++;
        @(negedge clk_i);
      end
      events_i = '0;
      busy_valid_i = 1'b0;
      idle_cycles(3);
    endtask

    // Add one cycle of events to the model, in counter order
    function automatic void count_events();
      model.counter[0] += events_i.fault;
      model.counter[1] += events_i.cpl_written;
      model.counter[2] += events_i.cpl_error;
      model.counter[3] += events_i.axi_error;
      model.counter[4] += events_i.spill;
      model.counter[5] += events_i.fill;
    endfunction

    task automatic wait_dbg_done();
      int n = 0;
      while (model.dbg_pending) begin
        @(negedge clk_i);
        if (++n > HANDSHAKE_TIMEOUT) $fatal(1, "FAIL: %s: debug read never completed", test_name);
      end
      idle_cycles(2);
    endtask

    function automatic int random_tenant();
      return $urandom_range(0, NUM_TENANTS - 1);
    endfunction

    // Tests
    task automatic test_header();
      int found;
      begin_test("header matches the register table");
      if (hdr_reg_count() != model.regs.size()) begin
        fail($sformatf("header lists %0d registers, table %0d", hdr_reg_count(), model.regs.size()
             ));
      end
      for (int i = 0; i < hdr_reg_count(); i++) begin
        string name = hdr_reg_name(i);
        if (!model.index_of.exists(name)) begin
          fail($sformatf("header register %s is not in the table", name));
        end else begin
          reg_info_t info = model.regs[model.index_of[name]];
          if (hdr_reg_scope(
                  i
              ) != info.scope || hdr_reg_offset(
                  i
              ) != info.offset || hdr_reg_reset(
                  i
              ) != info.reset || hdr_reg_mask(
                  i
              ) != info.mask || hdr_reg_access(
                  i
              ) != info.access) begin
            fail($sformatf(
                 "%s: header %0d %h %h %h %0d, table %0d %h %h %h %0d",
                 name,
                 hdr_reg_scope(
                     i
                 ),
                 hdr_reg_offset(
                     i
                 ),
                 hdr_reg_reset(
                     i
                 ),
                 hdr_reg_mask(
                     i
                 ),
                 hdr_reg_access(
                     i
                 ),
                 info.scope,
                 info.offset,
                 info.reset,
                 info.mask,
                 info.access
                 ));
          end
        end
      end
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (hdr_tenant(
                t
            ) != TENANT_BASE + TENANT_STRIDE * t || hdr_doorbell(
                t
            ) != DOORBELL_BASE + DOORBELL_STRIDE * t) begin
          fail($sformatf("tenant %0d block or doorbell base differs", t));
        end
      end
      begin
        string names[$] = '{
            "CTRL_ENABLE",
            "STATUS_IDLE",
            "RING_CTRL_ENABLE",
            "RING_CTRL_CLEAR_HALT",
            "RING_STATUS_HALTED",
            "RING_STATUS_DESC_ERROR",
            "RING_STATUS_CPL_ERROR",
            "RING_STATUS_MSI_ERROR",
            "FAULT_SEQ_VALID",
            "FAULT_SEQ_SEQ_MASK",
            "DBG_PAGE_INFO_COUNT_MASK",
            "DBG_PAGE_INFO_OWNER_SHIFT",
            "DBG_PAGE_INFO_OWNER_MASK",
            "DBG_PAGE_INFO_DONE",
            "POOL_PAGES_MAX",
            "TABLE_SLOTS_MAX",
            "RING_SIZE_MIN",
            "RING_SIZE_MAX",
            "WEIGHT_MAX",
            "QUANTUM_MAX",
            "STINT_MAX",
            "LIMIT_MAX",
            "POOL_BASE_ALIGN",
            "TABLE_BASE_ALIGN",
            "SQ_BASE_ALIGN",
            "CQ_BASE_ALIGN",
            "MSI_ADDR_ALIGN",
            "SAVE_BASE_ALIGN",
            "RESP_SLVERR"
        };
        int unsigned values[$] = '{
            1,
            1,
            1,
            2,
            1,
            2,
            4,
            8,
            'h8000_0000,
            'h1ff,
            'hff,
            8,
            'hf00,
            'h8000_0000,
            65536,
            1024,
            2,
            4096,
            255,
            65535,
            65535,
            65536,
            8192,
            4096,
            64,
            16,
            4,
            256,
            2
        };
        foreach (names[i]) begin
          int unsigned value = hdr_value(names[i], found);
          if (found == 0 || value != values[i]) begin
            fail($sformatf(
                 "header YR_%s is %h (found %0d), expected %h", names[i], value, found, values[i]));
          end
        end
      end
      end_test();
    endtask

    task automatic test_reset_values();
      begin_test("reset values");
      check_outputs("after reset");
      foreach (model.regs[i]) begin
        for (int t = 0; t < (model.regs[i].scope == SCOPE_GLOBAL ? 1 : NUM_TENANTS); t++) begin
          int unsigned data;
          logic [1:0] resp;
          bus_read(model.addr(model.regs[i].name, t), data, resp);
          if (resp != OKAY || data != model.regs[i].reset) begin
            fail($sformatf(
                 "%s[%0d] reads %h resp %0d after reset, expected %h",
                 model.regs[i].name,
                 t,
                 data,
                 resp,
                 model.regs[i].reset
                 ));
          end
        end
      end
      end_test();
    endtask

    task automatic test_unmapped();
      int unsigned holes[$] = '{
          'h01c,
          'h02c,
          'h03c,
          'h058,
          'h05c,
          'h068,
          'h06c,
          'h088,
          'h0fc,
          'h100,
          'hffc,
          'h2000,
          'h8000,
          'hfffc,
          'h1070,
          'h106c,
          'h10fc,
          'h1f6c,
          'h1ffc,
          'h10008,
          'h1000c,
          'h10800,
          'h10ffc,
          'h1f008,
          'h1fffc
      };
      begin_test("unmapped addresses");
      foreach (holes[i]) begin
        check_read(holes[i]);
        check_write(holes[i], $urandom());
        check_write(holes[i], 0);
      end

      // Byte lane bits are ignored
      for (int lane = 1; lane < 4; lane++) begin
        check_read(model.addr("ID") + lane);
        check_read(model.addr("QUANTUM") + lane);
      end
      check_write(model.addr("MSI_DATA", 5) + 3, 32'h1234_5678);
      check_read(model.addr("MSI_DATA", 5));
      end_test();
    endtask

    task automatic test_read_only();
      begin_test("read-only registers refuse writes");
      randomize_inputs();
      foreach (model.regs[i]) begin
        if (model.regs[i].access == ACCESS_RO) begin
          for (int t = 0; t < (model.regs[i].scope == SCOPE_GLOBAL ? 1 : NUM_TENANTS); t++) begin
            int unsigned addr = model.addr(model.regs[i].name, t);
            check_write(addr, $urandom());
            check_write(addr, model.regs[i].reset);
            check_read(addr);
          end
        end
      end
      set_inputs_reset();
      idle_cycles(2);
      end_test();
    endtask

    // Turn every ring off so that their base and size registers can be written
    task automatic rings_off();
      for (int t = 0; t < NUM_TENANTS; t++) begin
        if (model.get("RING_CTRL", t) != 0) expect_write("RING_CTRL", t, 0, 1'b1);
      end
    endtask

    task automatic test_readback();
      int refused_before = writes_refused;
      begin_test("read-write registers read back");
      for (int pass = 0; pass < 3; pass++) begin
        rings_off();
        foreach (model.regs[i]) begin
          string name = model.regs[i].name;
          if (model.regs[i].access == ACCESS_RO || name == "CTRL") continue;
          for (int t = 0; t < (model.regs[i].scope == SCOPE_GLOBAL ? 1 : NUM_TENANTS); t++) begin
            int unsigned addr = model.addr(name, t);
            if (name == "DB_SQ_TAIL" && model.get("SQ_SIZE", t) == 0) continue;
            if (name == "DB_CQ_HEAD" && model.get("CQ_SIZE", t) == 0) continue;
            check_write(addr, model.legal_value(name, t));
            if (name == "DBG_PAGE") wait_dbg_done();
            check_read(addr);
          end
        end
      end
      foreach (model.regs[i]) begin
        for (int t = 0; t < (model.regs[i].scope == SCOPE_GLOBAL ? 1 : NUM_TENANTS); t++) begin
          check_read(model.addr(model.regs[i].name, t));
        end
      end
      check_write(model.addr("CTRL"), 1);
      check_read(model.addr("CTRL"));
      check_write(model.addr("CTRL"), 0);
      check_read(model.addr("CTRL"));
      if (writes_refused != refused_before) begin
        fail($sformatf("%0d legal writes refused", writes_refused - refused_before));
      end
      end_test();
    endtask

    task automatic test_illegal_values();
      int t = random_tenant();
      int u = (t + 1) % NUM_TENANTS;
      begin_test("illegal values are refused");
      apply_reset(3);
      check_outputs("after reset");

      // Weight
      expect_write("WEIGHT", t, 0, 1'b0);
      expect_write("WEIGHT", t, 256, 1'b0);
      expect_write("WEIGHT", t, 255, 1'b1);
      expect_write("WEIGHT", t, 1, 1'b1);

      // Ring sizes
      expect_write("SQ_SIZE", t, 1, 1'b0);
      expect_write("SQ_SIZE", t, 3, 1'b0);
      expect_write("SQ_SIZE", t, 6, 1'b0);
      expect_write("SQ_SIZE", t, 4095, 1'b0);
      expect_write("SQ_SIZE", t, 8192, 1'b0);
      expect_write("SQ_SIZE", t, 32'h8000_0000, 1'b0);
      expect_write("SQ_SIZE", t, 2, 1'b1);
      expect_write("SQ_SIZE", t, 4096, 1'b1);
      expect_write("SQ_SIZE", t, 0, 1'b1);
      expect_write("CQ_SIZE", t, 1, 1'b0);
      expect_write("CQ_SIZE", t, 5, 1'b0);
      expect_write("CQ_SIZE", t, 12, 1'b0);
      expect_write("CQ_SIZE", t, 8192, 1'b0);
      expect_write("CQ_SIZE", t, 4096, 1'b1);
      expect_write("CQ_SIZE", t, 2, 1'b1);

      // Alignment and high halves
      expect_write("POOL_BASE_LO", 0, 32'h1000, 1'b0);
      expect_write("POOL_BASE_LO", 0, 32'h2000, 1'b1);
      expect_write("TABLE_BASE_LO", 0, 32'h800, 1'b0);
      expect_write("TABLE_BASE_LO", 0, 32'h1000, 1'b1);
      expect_write("SQ_BASE_LO", t, 32'h20, 1'b0);
      expect_write("SQ_BASE_LO", t, 32'h40, 1'b1);
      expect_write("CQ_BASE_LO", t, 32'h8, 1'b0);
      expect_write("CQ_BASE_LO", t, 32'h10, 1'b1);
      expect_write("MSI_ADDR_LO", t, 32'h2, 1'b0);
      expect_write("MSI_ADDR_LO", t, 32'hffff_fffc, 1'b1);
      expect_write("SAVE_BASE_LO", t, 32'h80, 1'b0);
      expect_write("SAVE_BASE_LO", t, 32'h100, 1'b1);
      foreach (model.regs[i]) begin
        string name = model.regs[i].name;
        if (name.len() > 3 && name.substr(name.len() - 3, name.len() - 1) == "_HI") begin
          expect_write(name, t, 32'h100, 1'b0);
          expect_write(name, t, 32'hff, 1'b1);
        end
      end

      // Global limits
      expect_write("POOL_PAGES", 0, 0, 1'b0);
      expect_write("POOL_PAGES", 0, 65537, 1'b0);
      expect_write("POOL_PAGES", 0, 1, 1'b1);
      expect_write("POOL_PAGES", 0, 65536, 1'b1);
      expect_write("TABLE_SLOTS", 0, 1025, 1'b0);
      expect_write("TABLE_SLOTS", 0, 1024, 1'b1);
      expect_write("QUANTUM", 0, 0, 1'b0);
      expect_write("QUANTUM", 0, 65536, 1'b0);
      expect_write("QUANTUM", 0, 65535, 1'b1);
      expect_write("ATTR_OPERAND", 0, 32'h0000_0008, 1'b0);
      expect_write("ATTR_TABLE", 0, 32'h0000_1000, 1'b0);
      expect_write("ATTR_SAVE", 0, 32'h8000_0000, 1'b0);
      expect_write("ATTR_RING", 0, 32'h0000_0ff7, 1'b1);
      expect_write("ATTR_OPERAND", 0, 32'h0000_01f5, 1'b1);
      expect_write("ATTR_CPL", 0, 32'h0000_0000, 1'b1);
      expect_write("ATTR_URGENT", 0, 32'h0000_0477, 1'b0);
      expect_write("ATTR_URGENT", 0, 32'h0000_0f00, 1'b1);
      expect_write("STINT", 0, 65536, 1'b0);
      expect_write("STINT", 0, 0, 1'b1);
      expect_write("STINT", 0, 65535, 1'b1);
      expect_write("SOFTMAX_SCALE", 0, 32'h7f80_0000, 1'b0);
      expect_write("SOFTMAX_SCALE", 0, 32'h7fc0_0000, 1'b0);
      expect_write("SOFTMAX_SCALE", 0, 32'hff80_0001, 1'b0);
      expect_write("SOFTMAX_SCALE", 0, 32'h7f7f_ffff, 1'b1);
      expect_write("SOFTMAX_SCALE", 0, 32'hbf80_0000, 1'b1);
      expect_write("CTRL", 0, 2, 1'b0);
      expect_write("CTRL", 0, 32'h8000_0001, 1'b0);

      // Reserve and limit
      expect_write("RESERVE", t, 1, 1'b0);
      expect_write("LIMIT", t, 65537, 1'b0);
      expect_write("LIMIT", t, 100, 1'b1);
      expect_write("RESERVE", t, 101, 1'b0);
      expect_write("RESERVE", t, 100, 1'b1);
      expect_write("LIMIT", t, 99, 1'b0);
      expect_write("LIMIT", t, 100, 1'b1);
      expect_write("LIMIT", t, 65536, 1'b1);
      expect_write("POOL_PAGES", 0, 150, 1'b1);
      expect_write("LIMIT", u, 65536, 1'b1);
      expect_write("RESERVE", u, 51, 1'b0);
      expect_write("RESERVE", u, 50, 1'b1);
      expect_write("POOL_PAGES", 0, 149, 1'b0);
      expect_write("RESERVE", t, 101, 1'b0);
      expect_write("RESERVE", t, 40, 1'b1);
      expect_write("RESERVE", u, 110, 1'b1);
      expect_write("POOL_PAGES", 0, 150, 1'b1);
      expect_write("RESERVE", t, 0, 1'b1);
      expect_write("RESERVE", u, 0, 1'b1);
      expect_write("POOL_PAGES", 0, 65536, 1'b1);

      // Doorbells against the ring size
      expect_write("SQ_SIZE", t, 0, 1'b1);
      expect_write("DB_SQ_TAIL", t, 0, 1'b0);
      expect_write("CQ_SIZE", t, 0, 1'b1);
      expect_write("DB_CQ_HEAD", t, 0, 1'b0);
      expect_write("SQ_SIZE", t, 16, 1'b1);
      expect_write("CQ_SIZE", t, 8, 1'b1);
      expect_write("DB_SQ_TAIL", t, 16, 1'b0);
      expect_write("DB_SQ_TAIL", t, 32'h1_000f, 1'b0);
      expect_write("DB_SQ_TAIL", t, 15, 1'b1);
      expect_write("DB_CQ_HEAD", t, 8, 1'b0);
      expect_write("DB_CQ_HEAD", t, 7, 1'b1);
      expect_write("DB_SQ_TAIL", u, 0, 1'b0);

      // Ring enable needs both sizes
      expect_write("RING_CTRL", u, 1, 1'b0);
      expect_write("RING_CTRL", u, 3, 1'b0);
      expect_write("RING_CTRL", t, 4, 1'b0);
      expect_write("SQ_SIZE", u, 4, 1'b1);
      expect_write("RING_CTRL", u, 1, 1'b0);
      expect_write("RING_CTRL", u, 2, 1'b1);

      // Ring registers locked while the ring is enabled
      expect_write("RING_CTRL", t, 1, 1'b1);
      expect_write("SQ_BASE_LO", t, 32'h1000, 1'b0);
      expect_write("SQ_BASE_HI", t, 32'h1, 1'b0);
      expect_write("SQ_SIZE", t, 32, 1'b0);
      expect_write("SQ_SIZE", t, 0, 1'b0);
      expect_write("CQ_BASE_LO", t, 32'h1000, 1'b0);
      expect_write("CQ_BASE_HI", t, 32'h1, 1'b0);
      expect_write("CQ_SIZE", t, 32, 1'b0);
      expect_write("MSI_ADDR_LO", t, 32'h40, 1'b1);
      expect_write("WEIGHT", t, 7, 1'b1);
      expect_write("SQ_BASE_LO", u, 32'h1000, 1'b1);
      expect_write("DB_SQ_TAIL", t, 3, 1'b1);
      expect_write("RING_CTRL", t, 0, 1'b1);
      expect_write("SQ_BASE_LO", t, 32'h1000, 1'b1);

      // Pool and table locked while the engine is enabled
      expect_write("CTRL", 0, 1, 1'b1);
      expect_write("POOL_BASE_LO", 0, 32'h4000, 1'b0);
      expect_write("POOL_BASE_HI", 0, 32'h1, 1'b0);
      expect_write("POOL_PAGES", 0, 1000, 1'b0);
      expect_write("TABLE_BASE_LO", 0, 32'h4000, 1'b0);
      expect_write("TABLE_BASE_HI", 0, 32'h1, 1'b0);
      expect_write("TABLE_SLOTS", 0, 10, 1'b0);
      expect_write("QUANTUM", 0, 512, 1'b1);
      expect_write("SOFTMAX_SCALE", 0, 32'h3f80_0000, 1'b1);
      expect_write("LIMIT", t, 10, 1'b1);
      expect_write("RESERVE", t, 5, 1'b1);
      expect_write("RESERVE", t, 11, 1'b0);
      expect_write("CTRL", 0, 0, 1'b1);
      expect_write("POOL_BASE_LO", 0, 32'h4000, 1'b1);
      expect_write("TABLE_SLOTS", 0, 10, 1'b1);

      // Partial strobes on legal values
      begin
        logic [3:0] strobes[$] = '{4'h0, 4'h1, 4'h3, 4'h7, 4'he, 4'h8, 4'hc};
        foreach (strobes[k]) begin
          expect_write("MSI_DATA", t, $urandom(), 1'b0, strobes[k]);
          expect_write("WEIGHT", u, 9, 1'b0, strobes[k]);
          expect_write("DB_SQ_TAIL", t, 1, 1'b0, strobes[k]);
          expect_write("CTRL", 0, 1, 1'b0, strobes[k]);
        end
      end
      expect_write("MSI_DATA", t, 32'hcafe_f00d, 1'b1);
      end_test();
    endtask

    task automatic test_channel_order();
      begin_test("AW and W in either order");
      for (int order = 0; order < 3; order++) begin
        for (int gap = 0; gap < 6; gap++) begin
          int t = random_tenant();
          check_write(model.addr("MSI_DATA", t), $urandom(), 4'hf, order, gap);
          check_read(model.addr("MSI_DATA", t));
          check_write(model.addr("WEIGHT", t), $urandom_range(0, 2), 4'hf, order, gap);
          check_read(model.addr("WEIGHT", t));
        end
      end

      // W long before AW, and AW long before W
      check_write(model.addr("WIN_SIZE_LO", 2), 32'h0abc_0000, 4'hf, 2, 30);
      check_write(model.addr("WIN_BASE_LO", 3), 32'h0def_0000, 4'hf, 1, 30);
      check_read(model.addr("WIN_SIZE_LO", 2));
      check_read(model.addr("WIN_BASE_LO", 3));
      end_test();
    endtask

    task automatic test_backpressure();
      begin_test("backpressure on B and R");
      backpressure = 1'b1;
      max_stall = 12;
      for (int i = 0; i < 60; i++) begin
        int t = random_tenant();
        check_write(model.addr("SAVE_BASE_LO", t), model.legal_value("SAVE_BASE_LO", t));
        check_read(model.addr("SAVE_BASE_LO", t));
        check_read($urandom_range(0, 'h1ffff));
      end
      max_stall = 4;
      end_test();
    endtask

    task automatic test_doorbells();
      begin_test("doorbell and clear-halt pulses");
      rings_off();
      for (int t = 0; t < NUM_TENANTS; t++) begin
        expect_write("SQ_SIZE", t, 1 << model.pick(1, 12), 1'b1);
        expect_write("CQ_SIZE", t, 1 << model.pick(1, 12), 1'b1);
      end
      for (int i = 0; i < 80; i++) begin
        int t = random_tenant();
        int unsigned tail = model.pick(0, model.get("SQ_SIZE", t) - 1);
        int unsigned head = model.pick(0, model.get("CQ_SIZE", t) - 1);
        expect_write("DB_SQ_TAIL", t, tail, 1'b1);
        if (sq_tail_at_pulse[t] != ring_idx_t'(tail)) begin
          fail($sformatf(
               "tenant %0d SQ tail at its pulse %0d, expected %0d", t, sq_tail_at_pulse[t], tail));
        end
        check_read(model.addr("DB_SQ_TAIL", t));
        check_read(model.addr("SQ_TAIL", t));
        expect_write("DB_CQ_HEAD", t, head, 1'b1);
        if (cq_head_at_pulse[t] != ring_idx_t'(head)) begin
          fail($sformatf(
               "tenant %0d CQ head at its pulse %0d, expected %0d", t, cq_head_at_pulse[t], head));
        end
        check_read(model.addr("DB_CQ_HEAD", t));
        check_read(model.addr("CQ_HEAD", t));
        expect_write("DB_SQ_TAIL", t, model.get("SQ_SIZE", t), 1'b0);
        expect_write("RING_CTRL", t, $urandom_range(1, 3), 1'b1);
        check_read(model.addr("RING_CTRL", t));
        if ($urandom_range(0, 3) == 0) rings_off();
      end

      // A new size restarts the software index, the same size keeps it
      rings_off();
      expect_write("SQ_SIZE", 4, 32, 1'b1);
      expect_write("CQ_SIZE", 4, 32, 1'b1);
      expect_write("DB_SQ_TAIL", 4, 9, 1'b1);
      expect_write("DB_CQ_HEAD", 4, 7, 1'b1);
      expect_write("SQ_SIZE", 4, 32, 1'b1);
      expect_write("CQ_SIZE", 4, 32, 1'b1);
      check_read(model.addr("SQ_TAIL", 4));
      check_read(model.addr("CQ_HEAD", 4));
      expect_write("SQ_SIZE", 4, 64, 1'b1);
      check_read(model.addr("SQ_TAIL", 4));
      expect_write("CQ_SIZE", 4, 64, 1'b1);
      check_read(model.addr("CQ_HEAD", 4));
      if (model.get("SQ_TAIL", 4) != 0 || model.get("CQ_HEAD", 4) != 0) begin
        fail("model kept an index across a new size");
      end
      end_test();
    endtask

    task automatic test_debug_page();
      int unsigned data;
      logic [1:0] resp;
      begin_test("page count read through DBG_PAGE");
      for (int i = 0; i < 20; i++) begin
        page_t page = page_t'(model.pick(0, model.get("POOL_PAGES") - 1));
        expect_write("DBG_PAGE", 0, page, 1'b1);
        wait_dbg_done();
        check_read(model.addr("DBG_PAGE_INFO"));
        check_read(model.addr("DBG_PAGE"));
      end

      // Hold the request and try a second one
      dbg_hold = 1'b1;
      expect_write("DBG_PAGE", 0, 16'h1234, 1'b1);
      check_read(model.addr("DBG_PAGE_INFO"));
      repeat (10) begin
        @(negedge clk_i);
        if (!dbg_req_valid_o || dbg_page_o != 16'h1234) fail("debug request not held");
      end
      expect_write("DBG_PAGE", 0, 16'h0042, 1'b0);
      check_read(model.addr("DBG_PAGE"));
      dbg_hold = 1'b0;
      wait_dbg_done();
      bus_read(model.addr("DBG_PAGE_INFO"), data, resp);
      if (data != (FLAG_BIT31 | (int'(dbg_owner_of(16'h1234)) << 8) | dbg_count_of(16'h1234))) begin
        fail($sformatf("DBG_PAGE_INFO %h after the held read", data));
      end
      check_read(model.addr("DBG_PAGE_INFO"));

      // Pages beyond the pool
      expect_write("POOL_PAGES", 0, 300, 1'b1);
      expect_write("DBG_PAGE", 0, 300, 1'b0);
      expect_write("DBG_PAGE", 0, 32'h1_0000, 1'b0);
      expect_write("DBG_PAGE", 0, 299, 1'b1);
      wait_dbg_done();
      check_read(model.addr("DBG_PAGE_INFO"));
      expect_write("POOL_PAGES", 0, 65536, 1'b1);
      expect_write("DBG_PAGE", 0, 65535, 1'b1);
      wait_dbg_done();
      check_read(model.addr("DBG_PAGE_INFO"));
      if (dbg_requests == 0) fail("no debug request reached the allocator");
      end_test();
    endtask

    task automatic test_counters();
      begin_test("event counters");
      foreach (model.counter_names[i]) check_read(model.addr(model.counter_names[i]));
      for (int round = 0; round < 4; round++) begin
        pulse_events(model.pick(1, 120));
        foreach (model.counter_names[i]) check_read(model.addr(model.counter_names[i]));
      end

      // Back to back on every input, at the most each can carry
      for (int c = 0; c < 50; c++) begin
        events_i = '1;
        count_events();
        @(negedge clk_i);
      end
      events_i = '0;
      idle_cycles(3);
      foreach (model.counter_names[i]) check_read(model.addr(model.counter_names[i]));

      // Several faults and failed bursts in one cycle, each read at the first edge the rule allows
      for (int c = 0; c < 40; c++) begin
        events_i = '0;
        events_i.fault = fault_count_t'($urandom_range(2, 4));
        events_i.axi_error = 2'd2;
        count_events();
        @(negedge clk_i);
        events_i = '0;
        check_read(model.addr(c % 2 == 0 ? "FAULT_COUNT" : "AXI_ERROR_COUNT"));
      end
      foreach (model.counter_names[i]) check_read(model.addr(model.counter_names[i]));
      foreach (model.counter_names[i]) check_write(model.addr(model.counter_names[i]), 0);
      foreach (model.counter_names[i]) check_read(model.addr(model.counter_names[i]));
      end_test();
    endtask

    task automatic read_array_cycles();
      for (int t = 0; t < NUM_TENANTS; t++) check_read(model.addr("ARRAY_CYCLES", t));
    endtask

    task automatic test_array_cycles();
      begin_test("array-busy cycles per tenant");
      read_array_cycles();
      for (int round = 0; round < 4; round++) begin
        pulse_events(model.pick(1, 200));
        read_array_cycles();
      end

      // Every cycle on one tenant
      busy_tenant_i = tenant_t'(random_tenant());
      for (int c = 0; c < 300; c++) begin
        busy_valid_i = 1'b1;
        model.array_cycles[busy_tenant_i]++;
        @(negedge clk_i);
      end
      busy_valid_i = 1'b0;
      idle_cycles(3);
      read_array_cycles();

      // A cycle sampled one edge before the AR handshake must be counted
      for (int k = 0; k < 16; k++) begin
        int t = random_tenant();
        busy_valid_i  = 1'b1;
        busy_tenant_i = tenant_t'(t);
        model.array_cycles[t]++;
        @(negedge clk_i);
        busy_valid_i  = 1'b0;
        busy_tenant_i = tenant_t'($urandom());
        check_read(model.addr("ARRAY_CYCLES", t));
      end

      // Read-only
      for (int t = 0; t < NUM_TENANTS; t += 5) begin
        check_write(model.addr("ARRAY_CYCLES", t), $urandom());
        check_read(model.addr("ARRAY_CYCLES", t));
      end
      end_test();
    endtask

    // Every register with each protection; only the doorbell pages take unprivileged accesses
    task automatic test_protection();
      int unprivileged_refused = 0;
      int doorbells_taken = 0;
      begin_test("protection bits");
      rings_off();
      for (int t = 0; t < NUM_TENANTS; t += 3) begin
        check_write(model.addr("SQ_SIZE", t), 64);
        check_write(model.addr("CQ_SIZE", t), 32);
      end
      randomize_inputs();
      idle_cycles(2);
      foreach (model.regs[i]) begin
        string name = model.regs[i].name;
        int t = model.regs[i].scope == SCOPE_GLOBAL ? 0 : 3 * $urandom_range(0, 5);
        int unsigned addr = model.addr(name, t);
        for (int prot = 0; prot < 8; prot++) begin
          int unsigned expected;
          bit taken = model.read(addr, expected, 3'(prot));
          check_read(addr, prot);
          check_write(addr, model.legal_value(name, t), 4'hf, -1, -1, prot);
          if (model.dbg_pending) wait_dbg_done();
          check_read(addr, PROT_PRIVILEGED);
          if (!prot[0] && !taken) unprivileged_refused++;
          if (!prot[0] && taken) doorbells_taken++;
        end
      end

      // Unmapped words are refused with either protection
      for (int k = 0; k < 20; k++) begin
        int unsigned any = $urandom_range(0, 'h1ffff);
        check_read(any, $urandom_range(0, 7));
        check_write(any, $urandom(), 4'hf, -1, -1, $urandom_range(0, 7));
      end
      $display("INFO: %0d unprivileged accesses refused, %0d doorbell accesses taken",
               unprivileged_refused, doorbells_taken);
      if (unprivileged_refused == 0 || doorbells_taken == 0) begin
        fail("no unprivileged access was refused, or no doorbell access was taken");
      end
      set_inputs_reset();
      idle_cycles(2);
      end_test();
    endtask

    task automatic test_status_inputs();
      string names[$] = '{"SQ_HEAD", "CQ_TAIL", "USED", "RING_STATUS", "FAULT_SEQ"};
      begin_test("status inputs");
      for (int round = 0; round < 6; round++) begin
        randomize_inputs();
        idle_cycles(2);
        check_read(model.addr("STATUS"));
        for (int t = 0; t < NUM_TENANTS; t++) begin
          foreach (names[k]) check_read(model.addr(names[k], t));
        end
      end
      set_inputs_reset();
      idle_cycles(2);
      end_test();
    endtask

    // Charge pages to one tenant, as the allocator reports them
    task automatic set_used(int t, int pages);
      used_i[t] = page_count_t'(pages);
      mirror_inputs();
      idle_cycles(2);
    endtask

    // The reserves must stay available beside the pages charged, and the pool cannot shrink
    // below a charged page
    task automatic test_pool_charges();
      begin_test("POOL_PAGES and RESERVE against the charges");
      apply_reset(3);
      set_inputs_reset();
      expect_write("POOL_PAGES", 0, 10, 1'b1);
      expect_write("LIMIT", 0, 10, 1'b1);
      expect_write("LIMIT", 1, 10, 1'b1);

      // Tenant 0 holds the whole pool, then half of it
      set_used(0, 10);
      expect_write("RESERVE", 1, 5, 1'b0);
      expect_write("RESERVE", 1, 0, 1'b1);
      set_used(0, 5);
      expect_write("RESERVE", 1, 6, 1'b0);
      expect_write("RESERVE", 1, 5, 1'b1);
      expect_write("RESERVE", 0, 6, 1'b0);
      expect_write("RESERVE", 0, 5, 1'b1);
      expect_write("RESERVE", 1, 4, 1'b1);
      expect_write("RESERVE", 0, 6, 1'b1);

      // A charged page blocks a smaller pool but not a larger one
      expect_write("POOL_PAGES", 0, 12, 1'b1);
      expect_write("POOL_PAGES", 0, 12, 1'b1);
      expect_write("POOL_PAGES", 0, 11, 1'b0);
      set_used(0, 0);
      set_used(15, 1);
      expect_write("POOL_PAGES", 0, 11, 1'b0);
      set_used(15, 0);
      expect_write("POOL_PAGES", 0, 9, 1'b0);
      expect_write("POOL_PAGES", 0, 10, 1'b1);
      expect_write("RESERVE", 0, 0, 1'b1);
      expect_write("POOL_PAGES", 0, 4, 1'b1);
      expect_write("RESERVE", 1, 0, 1'b1);

      // A reservation decision under way delays the check, never the rule
      held_max = 60;
      set_used(2, 3);
      expect_write("POOL_PAGES", 0, 3, 1'b0);
      expect_write("LIMIT", 2, 8, 1'b1);
      expect_write("RESERVE", 2, 2, 1'b1);
      expect_write("RESERVE", 2, 2, 1'b1);
      set_used(3, 1);
      expect_write("RESERVE", 2, 4, 1'b0);
      expect_write("RESERVE", 2, 3, 1'b1);
      set_used(2, 0);
      set_used(3, 0);
      expect_write("POOL_PAGES", 0, 65536, 1'b1);
      expect_write("POOL_PAGES", 0, 65536, 1'b1);
      held_max = 5;
      expect_write("RESERVE", 2, 0, 1'b1);
      $display("INFO: %0d holds answered, %0d allocator restarts", holds_answered,
               restart_pulses);
      if (holds_answered == 0 || restart_pulses == 0) fail("no hold answered or no restart");
      set_inputs_reset();
      idle_cycles(2);
      end_test();
    endtask

    // Drive a channel without waiting for it, for the reset cases
    task automatic raise_aw(int unsigned addr);
      s_axil_awvalid_i = 1'b1;
      s_axil_awaddr_i  = addr[AXIL_ADDR_W-1:0];
      s_axil_awprot_i  = PROT_PRIVILEGED;
    endtask

    task automatic raise_w(int unsigned data);
      s_axil_wvalid_i = 1'b1;
      s_axil_wdata_i  = data;
      s_axil_wstrb_i  = 4'hf;
    endtask

    task automatic accept_timeout(inout int n);
      @(negedge clk_i);
      if (++n > HANDSHAKE_TIMEOUT) $fatal(1, "FAIL: %s: channel not accepted", test_name);
    endtask

    task automatic wait_aw_accept();
      int n = 0;
      while (!s_axil_awready_o) accept_timeout(n);
      @(negedge clk_i);
      s_axil_awvalid_i = 1'b0;
    endtask

    task automatic wait_w_accept();
      int n = 0;
      while (!s_axil_wready_o) accept_timeout(n);
      @(negedge clk_i);
      s_axil_wvalid_i = 1'b0;
    endtask

    task automatic wait_ar_accept();
      int n = 0;
      while (!s_axil_arready_o) accept_timeout(n);
      @(negedge clk_i);
      s_axil_arvalid_i = 1'b0;
    endtask

    task automatic expect_no_response(int cycles);
      repeat (cycles) begin
        @(negedge clk_i);
        if (s_axil_bvalid_o || s_axil_rvalid_o) fail("response from before the reset");
      end
    endtask

    task automatic test_reset_mid_write();
      logic [1:0] resp;
      int pulses_before;
      begin_test("reset in the middle of a write");

      // AW taken, W not yet sent
      expect_write("WEIGHT", 2, 9, 1'b1);
      raise_aw(model.addr("WEIGHT", 2));
      wait_aw_accept();
      idle_cycles(2);
      apply_reset(3);
      check_outputs("after reset with AW held");
      raise_w(32'h5555_aaaa);
      wait_w_accept();
      expect_no_response(20);
      if (model.write(model.addr("MSI_DATA", 3), 32'h5555_aaaa, 4'hf) != 1'b1)
        fail("model refused");
      raise_aw(model.addr("MSI_DATA", 3));
      wait_aw_accept();
      get_b(resp);
      if (resp != OKAY) fail("write after reset refused");
      check_outputs("after the write that follows the reset");
      check_read(model.addr("WEIGHT", 2));
      check_read(model.addr("MSI_DATA", 3));

      // Whole write taken, reset while it is checked and committed
      for (int delay = 0; delay < 5; delay++) begin
        expect_write("SQ_SIZE", 7, 8, 1'b1);
        raise_aw(model.addr("DB_SQ_TAIL", 7));
        raise_w(5);
        fork
          wait_aw_accept();
          wait_w_accept();
        join
        idle_cycles(delay);
        pulses_before = sq_pulses[7];
        apply_reset(2);
        expect_no_response(10);

        // The doorbell may have been committed before the reset, but only once
        if (sq_pulses[7] > pulses_before + 1) fail("doorbell pulsed twice");
        model.sq_pulses[7] = sq_pulses[7];
        check_outputs($sformatf("after reset %0d cycles into a write", delay));
        check_read(model.addr("SQ_TAIL", 7));
      end

      // Reset while B waits
      s_axil_bready_i = 1'b0;
      if (model.write(model.addr("MSI_DATA", 1), 32'h1111_2222, 4'hf) != 1'b1)
        fail("model refused");
      raise_aw(model.addr("MSI_DATA", 1));
      raise_w(32'h1111_2222);
      fork
        wait_aw_accept();
        wait_w_accept();
      join
      while (!s_axil_bvalid_o) @(negedge clk_i);
      idle_cycles(3);
      apply_reset(2);
      expect_no_response(10);
      check_outputs("after reset with B pending");

      // Reset while R waits, and while the read is looked up
      for (int delay = 0; delay < 3; delay++) begin
        s_axil_arvalid_i = 1'b1;
        s_axil_araddr_i  = model.addr("ID");
        s_axil_arprot_i  = PROT_PRIVILEGED;
        wait_ar_accept();
        idle_cycles(delay);
        apply_reset(2);
        expect_no_response(10);
      end
      check_read(model.addr("ID"));
      end_test();
    endtask

    task automatic test_access_after_reset();
      int unsigned data;
      logic [1:0] resp;
      logic [1:0] bresp;
      begin_test("access in the first cycle after reset");
      for (int round = 0; round < 6; round++) begin
        int t = random_tenant();
        int waited = 0;
        rst_ni = 1'b0;
        s_axil_awvalid_i = 1'b0;
        s_axil_wvalid_i = 1'b0;
        s_axil_arvalid_i = 1'b0;
        idle_cycles(2);

        // Release the reset, then raise every channel at once in the first three rounds, and in
        // the first cycle after the synchronized reset rises in the last three
        rst_ni = 1'b1;
        model.reset();
        if (round >= 3) begin
          while (!regs_rst_n) begin
            idle_cycles(1);
            waited++;
          end
          if (waited != 2) fail($sformatf("block left reset %0d cycles after the input", waited));
        end
        if (model.write(model.addr("MSI_DATA", t), 32'h600d_0000 + round, 4'hf) != 1'b1) begin
          fail("model refused");
        end
        fork
          send_aw(model.addr("MSI_DATA", t));
          send_w(32'h600d_0000 + round, 4'hf);
          send_ar(model.addr(round % 3 == 0 ? "ID" : "WEIGHT", t));
        join
        fork
          get_b(bresp);
          get_r(data, resp);
        join
        if (bresp != OKAY) fail("write in the first cycle after reset refused");
        if (resp != OKAY || data != (round % 3 == 0 ? 32'h5944_5341 : 1)) begin
          fail($sformatf("read in the first cycle after reset gave %h resp %0d", data, resp));
        end
        check_outputs("after the first access");
        check_read(model.addr("MSI_DATA", t));
      end
      end_test();
    endtask

    task automatic test_concurrent();
      begin_test("read and write at the same time");
      for (int i = 0; i < 40; i++) begin
        int t = random_tenant();
        int unsigned old_value = model.get("MSI_DATA", t);
        int unsigned new_value = $urandom();
        int unsigned data;
        logic [1:0] resp;
        logic [1:0] rresp;
        void'(model.write(model.addr("MSI_DATA", t), new_value, 4'hf));
        fork
          bus_write(model.addr("MSI_DATA", t), new_value, 4'hf, $urandom_range(0, 2),
                    $urandom_range(0, 2), resp);
          begin
            idle_cycles($urandom_range(0, 4));
            bus_read(model.addr("MSI_DATA", t), data, rresp);
          end
        join
        if (resp != OKAY || rresp != OKAY || (data != old_value && data != new_value)) begin
          fail($sformatf("overlapping read gave %h, expected %h or %h", data, old_value, new_value
               ));
        end
        check_outputs("after overlapping access");
      end
      end_test();
    endtask

    // A register address for streams, away from DBG_PAGE whose rule depends on the allocator
    function automatic int unsigned stream_addr();
      string name;
      do begin
        name = model.regs[$urandom_range(0, model.regs.size()-1)].name;
      end while (name == "DBG_PAGE");
      return model.addr(name, random_tenant()) | $urandom_range(0, 3);
    endfunction

    task automatic test_back_to_back();
      begin_test("requests issued back to back");
      backpressure = 1'b1;
      for (int round = 0; round < 6; round++) begin
        int unsigned addrs[$];
        int unsigned values[$];
        int unsigned expected[$];
        bit mapped[$];
        logic [3:0] strobes[$];
        bit accepted[$];

        // Reads
        for (int i = 0; i < 24; i++) begin
          int unsigned addr = $urandom_range(
              0, 7
          ) == 0 ? $urandom_range(
              0, 'h1ffff
          ) : stream_addr();
          int unsigned data;
          mapped.push_back(model.read(addr, data));
          addrs.push_back(addr);
          expected.push_back(data);
        end
        fork
          foreach (addrs[i]) send_ar(addrs[i]);
          foreach (addrs[i]) begin
            int unsigned data;
            logic [1:0] resp;
            get_r(data, resp);
            if (resp != (mapped[i] ? OKAY : SLVERR) || data != expected[i]) begin
              fail($sformatf(
                   "read %0d of the stream %s: %h resp %0d, expected %h",
                   i,
                   model.describe(
                       addrs[i]
                   ),
                   data,
                   resp,
                   expected[i]
                   ));
            end
          end
        join

        // Writes on free-running AW and W streams
        addrs.delete();
        for (int i = 0; i < 24; i++) begin
          int unsigned addr = stream_addr();
          int index;
          int t;
          int unsigned value;
          logic [3:0] strb = $urandom_range(0, 7) == 0 ? 4'($urandom()) : 4'hf;
          void'(model.lookup(addr, index, t));
          value = $urandom_range(0, 1) == 0 ? model.edge_value(model.regs[index].name, t) :
              model.legal_value(model.regs[index].name, t);
          addrs.push_back(addr);
          values.push_back(value);
          strobes.push_back(strb);
          accepted.push_back(model.write(addr, value, strb));
        end
        fork
          foreach (addrs[i]) send_aw(addrs[i]);
          foreach (values[i]) send_w(values[i], strobes[i]);
          foreach (addrs[i]) begin
            logic [1:0] resp;
            get_b(resp);
            if (resp != (accepted[i] ? OKAY : SLVERR)) begin
              fail($sformatf(
                   "write %0d of the stream %s = %h: resp %0d",
                   i,
                   model.describe(
                       addrs[i]
                   ),
                   values[i],
                   resp
                   ));
            end
          end
        join
        check_outputs("after a stream of writes");
      end
      backpressure = 1'b0;
      end_test();
    endtask

    task automatic test_random();
      int unsigned ok_before = writes_ok;
      int unsigned refused_before = writes_refused;
      begin_test("random accesses");
      backpressure = 1'b1;
      unprivileged_percent = 10;
      for (int op = 0; op < RANDOM_OPS; op++) begin
        int choice = $urandom_range(0, 99);
        int index = $urandom_range(0, model.regs.size() - 1);
        string name = model.regs[index].name;
        int t = random_tenant();
        int unsigned addr = model.addr(name, t) | $urandom_range(0, 3);
        if (choice < 45) begin
          int unsigned value = $urandom_range(
              0, 2
          ) == 0 ? model.edge_value(
              name, t
          ) : model.legal_value(
              name, t
          );
          logic [3:0] strb = $urandom_range(0, 9) == 0 ? 4'($urandom()) : 4'hf;
          check_write(addr, value, strb);
          if (model.dbg_pending) wait_dbg_done();
        end else if (choice < 80) begin
          check_read(addr);
        end else if (choice < 85) begin
          int unsigned any = $urandom_range(0, 'h1ffff);
          if ($urandom_range(0, 1) == 0) check_read(any);
          else check_write(any, $urandom());
          if (model.dbg_pending) wait_dbg_done();
        end else if (choice < 90) begin
          randomize_inputs();
          idle_cycles(2);
        end else if (choice < 93) begin
          pulse_events(model.pick(1, 20));
        end else if (choice < 97) begin
          check_write(model.addr("RING_CTRL", t), model.legal_value("RING_CTRL", t));
        end else begin
          check_write(model.addr("CTRL"), model.pick(0, 1));
        end
      end
      $display("INFO: %0d random writes accepted, %0d refused", writes_ok - ok_before,
               writes_refused - refused_before);
      if (writes_ok == ok_before || writes_refused == refused_before) begin
        fail("random writes were all accepted or all refused");
      end
      set_inputs_reset();
      backpressure = 1'b0;
      unprivileged_percent = 0;
      end_test();
    endtask
  endclass

  regs_bench bench;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("INFO: seed %0d", seed);
    model = new();
    bench = new();

    s_axil_awvalid_i = 1'b0;
    s_axil_awaddr_i = '0;
    s_axil_awprot_i = '0;
    s_axil_wvalid_i = 1'b0;
    s_axil_wdata_i = '0;
    s_axil_wstrb_i = '0;
    s_axil_bready_i = 1'b0;
    s_axil_arvalid_i = 1'b0;
    s_axil_araddr_i = '0;
    s_axil_arprot_i = '0;
    s_axil_rready_i = 1'b0;
    dbg_req_ready_i = 1'b0;
    bench.set_inputs_reset();

    // Assert the reset before the first clock edge
    rst_ni = 1'b1;
    #1;
    rst_ni = 1'b0;
    @(negedge clk_i);
    bench.apply_reset(4);
    bench.idle_cycles(2);

    bench.test_header();
    bench.test_reset_values();
    bench.test_unmapped();
    bench.test_read_only();
    bench.test_readback();
    bench.test_illegal_values();
    bench.test_channel_order();
    bench.test_backpressure();
    bench.test_doorbells();
    bench.test_debug_page();
    bench.test_counters();
    bench.test_array_cycles();
    bench.test_protection();
    bench.test_status_inputs();
    bench.test_pool_charges();
    bench.test_reset_mid_write();
    bench.test_access_after_reset();
    bench.test_concurrent();
    bench.test_back_to_back();
    bench.test_random();

    $display("INFO: %0d edges in reset and %0d in the synchronizer cycles checked", reset_edges,
             sync_edges);
    if (sync_edges == 0) begin
      $display("FAIL: no edge of the synchronizer cycles was checked");
      tests_failed++;
    end
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0 || errors != 0) $fatal(1, "FAIL: tb_regs");
    $display("PASS: tb_regs");
    $finish;
  end

endmodule
