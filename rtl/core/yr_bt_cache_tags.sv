// Block-table cache tags

`include "yr_assert.svh"

module yr_bt_cache_tags
  import yr_pkg::*;
#(
    localparam int unsigned WayW = $clog2(BT_WAYS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup of one set
    input  logic    [BT_SET_W-1:0] lookup_set_i,
    input  seq_t                   lookup_seq_i,
    input  logic                   lookup_line_high_i,
    output logic                   hit_o,
    output logic    [    WayW-1:0] hit_way_o,
    output logic    [    WayW-1:0] victim_way_o,
    output logic                   victim_dirty_o,
    output seq_t                   victim_seq_o,
    output logic                   victim_line_high_o,
    output slot_t                  victim_slot_o,
    output tenant_t                victim_tenant_o,

    // Update of one line
    input  logic                   update_i,
    input  logic    [BT_SET_W-1:0] update_set_i,
    input  logic    [    WayW-1:0] update_way_i,
    input  logic                   mark_dirty_i,
    input  logic                   drop_i,
    input  logic                   allocate_i,
    input  logic                   allocate_dirty_i,
    input  seq_t                   allocate_seq_i,
    input  logic                   allocate_line_high_i,
    input  slot_t                  allocate_slot_i,
    input  tenant_t                allocate_tenant_i,
    output logic                   update_line_valid_o
);

  localparam int unsigned LineAddrW = $clog2(BT_LINES);

  typedef logic [WayW-1:0] way_t;

  // The low line bits of a cached line follow from its set
  typedef struct packed {
    seq_t    seq;
    logic    line_high;
    slot_t   slot;
    tenant_t tenant;
  } tag_t;

  logic [BT_LINES-1:0] line_valid_q;
  logic [BT_LINES-1:0] line_dirty_q;
  way_t victim_way_q[BT_SETS];

  logic [BT_WAYS-1:0] way_valid;
  logic [BT_WAYS-1:0] way_dirty;
  logic [BT_WAYS-1:0] way_hit;
  tag_t [BT_WAYS-1:0] way_tag;
  tag_t [BT_WAYS-1:0] update_tag;
`ifndef SYNTHESIS
  tag_t line_tag[BT_LINES];
`endif

  // Keep one tag array per way, so that each stays below the flop-array limit of synthesis
  for (genvar w = 0; w < BT_WAYS; w++) begin : g_way
    tag_t tag_q[BT_SETS];

    always_ff @(posedge clk_i) begin
      if (update_i && allocate_i && (update_way_i == way_t'(w))) begin
        tag_q[update_set_i] <= '{
            seq: allocate_seq_i,
            line_high: allocate_line_high_i,
            slot: allocate_slot_i,
            tenant: allocate_tenant_i
        };
      end
    end

    assign way_tag[w] = tag_q[lookup_set_i];
    assign update_tag[w] = tag_q[update_set_i];

`ifndef SYNTHESIS
    for (genvar s = 0; s < BT_SETS; s++) begin : g_set
      assign line_tag[s*BT_WAYS+w] = tag_q[s];
    end
`endif
  end

  // Read the four ways of the set
  always_comb begin
    for (int w = 0; w < BT_WAYS; w++) begin
      logic [LineAddrW-1:0] index;
      index = {lookup_set_i, way_t'(w)};
      way_valid[w] = line_valid_q[index];
      way_dirty[w] = line_dirty_q[index];
      way_hit[w] = way_valid[w] && (way_tag[w].seq == lookup_seq_i) &&
                   (way_tag[w].line_high == lookup_line_high_i);
    end
  end

  // Pick the hit, else an invalid way, else the round-robin way
  logic invalid_any;
  way_t invalid_way;

  always_comb begin
    hit_o = 1'b0;
    hit_way_o = '0;
    invalid_any = 1'b0;
    invalid_way = '0;
    for (int w = BT_WAYS - 1; w >= 0; w--) begin
      if (way_hit[w]) begin
        hit_o = 1'b1;
        hit_way_o = way_t'(w);
      end
      if (!way_valid[w]) begin
        invalid_any = 1'b1;
        invalid_way = way_t'(w);
      end
    end
  end

  assign victim_way_o = invalid_any ? invalid_way : victim_way_q[lookup_set_i];
  assign victim_dirty_o = way_valid[victim_way_o] && way_dirty[victim_way_o];
  assign victim_seq_o = way_tag[victim_way_o].seq;
  assign victim_line_high_o = way_tag[victim_way_o].line_high;
  assign victim_slot_o = way_tag[victim_way_o].slot;
  assign victim_tenant_o = way_tag[victim_way_o].tenant;

  // Update the line chosen by the lookup
  logic [LineAddrW-1:0] update_index;
  assign update_index = {update_set_i, update_way_i};
  assign update_line_valid_o = line_valid_q[update_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= '0;
      line_dirty_q <= '0;
      victim_way_q <= '{default: '0};
    end else if (update_i) begin
      if (mark_dirty_i) begin
        line_dirty_q[update_index] <= 1'b1;
      end
      if (drop_i) begin
        line_valid_q[update_index] <= 1'b0;
        line_dirty_q[update_index] <= 1'b0;
      end
      if (allocate_i) begin
        line_valid_q[update_index] <= 1'b1;
        line_dirty_q[update_index] <= allocate_dirty_i;
        victim_way_q[update_set_i] <= update_way_i + way_t'(1);
      end
    end
  end

  // Check
`ifndef SYNTHESIS
  logic duplicate_tag;

  always_comb begin
    duplicate_tag = 1'b0;
    for (int s = 0; s < BT_SETS; s++) begin
      for (int a = 0; a < BT_WAYS; a++) begin
        for (int b = a + 1; b < BT_WAYS; b++) begin
          if (line_valid_q[s*BT_WAYS+a] && line_valid_q[s*BT_WAYS+b] &&
              (line_tag[s*BT_WAYS+a].seq == line_tag[s*BT_WAYS+b].seq) &&
              (line_tag[s*BT_WAYS+a].line_high == line_tag[s*BT_WAYS+b].line_high)) begin
            duplicate_tag = 1'b1;
          end
        end
      end
    end
  end

  `YR_ASSERT_NEVER(a_unique_tags, duplicate_tag)
`endif

  `YR_ASSERT(a_one_hit, $onehot0(way_hit))
  `YR_ASSERT_NEVER(
      a_allocate_over_hit,
      update_i && allocate_i && line_valid_q[update_index] && (update_tag[update_way_i].seq == allocate_seq_i) && (update_tag[update_way_i].line_high == allocate_line_high_i))
  `YR_ASSERT_NEVER(a_dirty_valid, |(line_dirty_q & ~line_valid_q))

endmodule
