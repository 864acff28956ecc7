// Top-level testbench
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "access_attributes.h"
#include "axi_pins.h"
#include "command_file.h"
#include "lite_driver.h"
#include "memory.h"
#include "ref_model.h"
#include "service.h"
#include "setup.h"
#include "tenant_counters.h"

namespace yr {

struct PortState;
struct LimitState;

// The engine as the testbench sees it, so that this file builds without the simulator
class Dut {
 public:
  virtual ~Dut() = default;
  virtual void drive(bool reset_n, const ManagerIn& manager, const LiteOut& lite) = 0;
  virtual void clock(bool level) = 0;
  virtual ManagerOut manager() const = 0;
  virtual LiteIn lite() const = 0;
  virtual bool assertion_failed() const = 0;
  virtual void assertions(bool on) = 0;
};

struct Options {
  std::string case_path;
  std::string out_dir = ".";
  uint64_t seed = 0;
  bool seed_given = false;
  uint64_t max_cycles = 20'000'000;
  uint64_t hang_cycles = 300'000;
  bool verbose = false;
  unsigned keep_going = 0;
};

class Testbench {
 public:
  Testbench(Dut& dut, const Options& options);
  int run();

 private:
  struct Command {
    uint64_t serial = 0;
    uint8_t tenant = 0;
    uint16_t slot = 0;
    int line = 0;
    Descriptor descriptor;
    Operands operands;
    bool expecting = false;
    Status expected = kOk;
    uint64_t submit_cycle = 0;
    uint64_t doorbell_cycle = 0;
    uint64_t done_cycle = 0;
    bool measure = false;
    uint64_t measure_max_cycles = 0;
    double measure_min_share = 0.0;
    uint64_t beats_at_doorbell = 0;
    uint64_t descriptor_beat_cycle = 0;
    Effect effect;
    Status status = kOk;
    uint32_t freed_slot = 0;
    int hinted_seq = -1;
    int previous_hint = -1;
    int hint_value = -1;
    bool output_written = false;
    unsigned parent_reads = 0;
    std::set<uint64_t> setup_beats;
  };

  struct Ring {
    uint32_t sq_tail = 0;
    uint32_t sq_head = 0;
    uint32_t cq_head = 0;
    uint32_t cq_seen = 0;
    uint8_t phase = 1;
    bool hold = false;
    bool head_read_pending = false;
    std::set<uint32_t> lost_slots;
    uint32_t cq_written = 0;
    uint32_t cq_issued = 0;
    uint32_t cq_consumed = 0;
    uint32_t cq_lost = 0;
    uint32_t msi_count = 0;
    uint32_t trees = 0;
    std::multimap<uint16_t, std::shared_ptr<Command>> in_flight;
  };

  struct Arrival {
    uint8_t tenant;
    Completion entry;
    uint64_t cycle;
    bool lost;
    uint64_t entry_address;
  };

  struct ReadTrack {
    uint64_t address = 0;
    unsigned beat = 0;
  };

  struct WriteTrack {
    uint64_t address = 0;
    unsigned beats = 0;
    unsigned done = 0;
  };

  struct PageRead {
    uint32_t page;
    std::function<void(uint32_t)> done;
  };

  struct ErrorEvent {
    uint64_t cycle;
    bool read;
    uint64_t address;
    unsigned bytes;
  };

  // Clocking and reset
  void tick();
  void watch_ports(const ManagerOut& out, const ManagerIn& in);
  void descriptor_beat(uint64_t address);
  uint64_t port_interval(const Command& command, const Arrival& arrival) const;
  void report_measure(const Command& command, const Arrival& arrival, const std::string& name);
  void start_reset(unsigned cycles);
  ResetPhase phase() const;

  // Script
  void advance();
  bool execute(const Line& line);
  bool submit(const Line& line);
  void program(const std::vector<RegisterWrite>& writes, bool first_after_reset);
  void register_directive(const Line& line);
  void memory_directive(const Line& line);
  void error_directive(const Line& line);
  void hold_directive(const Line& line);
  void wait_directive(const Line& line);
  void reset_directive(const Line& line);
  bool quiet() const;
  unsigned in_flight() const;

  // Completions and scoring
  void poll_completions();
  void service_arrivals();
  void score(const Arrival& arrival, std::shared_ptr<Command> command, bool copy_committed);
  Uncertainty uncertainty_for(const Command& command) const;
  void check_sequence_order(const Command& command, const Ring& ring, const std::string& name);
  void check_failed_copy(const Arrival& arrival, std::shared_ptr<Command> command, uint32_t block, uint32_t copy);
  bool learn_pages(const Command& command, uint32_t first_position, uint32_t end_position, const Effect& effect,
                   bool may_miss = false);
  void check_rows(uint16_t seq, uint32_t block, const std::string& context);
  void dump_tree(const Command& command);
  void check_tenant_pages(uint8_t tenant);
  void read_page_info(uint32_t page, std::function<void(uint32_t)> done);
  void start_page_read();
  void poll_idle(uint64_t deadline);
  void expect_range(uint32_t address, uint32_t low, uint32_t high, const std::string& what);
  void expect_register(uint32_t address, uint32_t mask, uint32_t expected, const std::string& what);
  void final_check();

  // Traffic checks
  void on_read(const ReadEvent& event);
  void on_write(const WriteEvent& event);
  bool pool_read_allowed(uint32_t page, uint32_t first_slot, uint32_t last_slot, bool value_half) const;
  bool pool_write_allowed(uint32_t page, uint32_t first_slot, uint32_t last_slot, std::string& why) const;
  bool operand_read_allowed(uint64_t address, uint64_t bytes) const;
  bool operand_write_allowed(uint64_t address, uint64_t bytes) const;
  bool table_slot_allowed(uint32_t slot) const;
  void completion_write(uint8_t tenant, const WriteEvent& event);
  void completion_data(uint8_t tenant, const WriteEvent& event);
  void on_write_data(const WriteEvent& event);
  int32_t find_copy(const Command& command, uint16_t seq, uint32_t block) const;
  using RowPairs = std::map<uint32_t, std::pair<Row, Row>>;
  RowPairs later_rows(const Command& command) const;
  bool rows_match(uint16_t seq, uint32_t block, uint32_t physical, const RowPairs* later = nullptr) const;
  int32_t match_page(const Command& command, uint16_t seq, uint32_t block, uint32_t first_position, uint32_t end_position);
  void attribute_errors(Command& command, bool& possible, bool& required) const;
  bool command_touches(const Command& command, uint64_t address, bool read) const;
  int32_t page_serial(uint32_t physical) const;
  std::string page_holders(uint32_t serial) const;
  bool page_leaving(uint32_t serial, uint64_t except = 0) const;
  bool page_may_be_freed(uint32_t serial, uint64_t except) const;
  std::string running_commands() const;
  bool claimable(uint32_t physical) const;

  // Error paths
  bool setup_error(const Command& command) const;
  void note_output_write(uint64_t address, uint64_t bytes);
  void check_output_untouched(const Command& command, Status status, const std::string& name);
  bool child_table_write(const WriteEvent& event, uint32_t slot);
  void count_parent_reads(uint64_t address, uint64_t bytes, const std::string& where);
  void keep_aborted_draft(const Command& command, const Ring& ring);
  void learn_kept_draft(const Command& command, uint32_t length_before);
  bool unsure_draft_page(uint32_t serial) const;
  void settle_draft(uint16_t seq, bool released, const std::string& reason);
  void settle_moved_drafts();
  bool probe_unsure_drafts();
  void adopt_failed_accept(const Command& command);

  // Scheduler measurements, triggers and repeated jobs (testbench_sched.cpp)
  bool sched_directive(const Line& line);
  void sched_step();
  void sched_before_doorbell(const Command& command);
  void sched_after_score(const Command& command);
  bool sched_repeat_output(const Command& command);
  void sched_traffic(bool read, uint64_t address, uint64_t bytes);
  void sched_save_write(unsigned tenant, uint64_t address, uint64_t bytes, bool done);
  void sched_save_read(unsigned tenant, uint64_t address, uint64_t bytes);
  void sched_reset();
  void loop_start(const Line& line);
  void loop_queue(const Line& tree);
  void share_start(const Line& line);
  void share_stop();
  void share_step();
  void share_report();
  bool sharing_reads_due() const;
  void latency_step();
  void latency_poll(size_t index);
  void trigger_wait(const Line& line, bool read);
  void counters_directive(const Line& line);

  // Register port under traffic (testbench_port.cpp)
  void port_attach();
  bool port_directive(const Line& line);
  void port_ring(const Line& line);
  void port_pair(const Line& line);
  void port_idle(const Line& line);
  void port_idle_traffic(const std::string& what);
  bool port_holds_doorbell(unsigned tenant, const std::shared_ptr<Command>& command);
  // ARRAY_CYCLES, SPILL_COUNT and FILL_COUNT against completed TREEs (tenant_counters.cpp)
  bool tally_directive(const Line& line);
  void tally_after_score(const Command& command);
  void tally_save_traffic(unsigned tenant, bool read, uint64_t address, uint64_t bytes);
  void tally_reset();
  void tally_save_data(const WriteEvent& event);
  void check_spill_burst(unsigned tenant, const WriteEvent& event);

  // Engine stop and start, POOL_PAGES and RESERVE writes, pool and window bounds, and failed reads
  // of a TREE's table line ahead of it (testbench_limits.cpp)
  bool limits_directive(const Line& line);
  void limits_reset();
  bool pool_bound_check(uint64_t address, uint64_t bytes, const std::string& where);
  void window_check(uint64_t address, uint64_t bytes, bool read, const std::string& where);
  void table_read_ahead(const ReadEvent& event, uint32_t slot);
  void read_ahead_before_score(const Command& command, uint8_t status);

  // AxPROT, AxCACHE and AxQOS of every burst against its class
  enum AttributeMatch { kMatchNone, kMatchNormal, kMatchUrgent };
  AttributeMatch check_attributes(const std::string& where, const AccessAttributes& seen, unsigned kind, bool normal,
                                  bool urgent);
  void operand_read_attributes(const ReadEvent& event, uint64_t bytes, const std::string& where);
  void access_directive(const Line& line);
  void access_report();

  void fail(const std::string& text);
  void note(const std::string& text);

  Dut& dut_;
  Options options_;
  std::vector<Line> lines_;
  size_t next_line_ = 0;
  uint64_t seed_ = 1;

  SparseMemory memory_;
  std::unique_ptr<AxiMemory> axi_;
  std::unique_ptr<LiteDriver> lite_;
  RefModel model_;
  Setup setup_;
  bool configured_ = false;

  uint64_t cycle_ = 0;
  bool reset_n_ = false;
  unsigned reset_cycles_left_ = 0;
  uint64_t released_cycle_ = 0;
  uint64_t resets_ = 0;

  std::array<Ring, kTenants> rings_{};
  std::deque<Arrival> arrivals_;
  bool scoring_busy_ = false;
  unsigned checks_pending_ = 0;
  std::vector<std::shared_ptr<Command>> history_;
  uint64_t serial_ = 0;
  std::array<int, kSequences> owner_hint_{};
  std::array<uint64_t, kSequences> fault_cycle_{};
  std::set<uint32_t> claimed_slots_;
  std::vector<ErrorEvent> error_events_;
  std::unordered_map<uint32_t, uint64_t> pool_written_;
  std::unordered_map<uint32_t, uint32_t> physical_;

  bool expecting_ = false;
  Status expected_ = kOk;
  bool measure_next_ = false;
  std::array<ReadTrack, kReadIds> read_track_{};
  std::deque<WriteTrack> write_track_;
  std::deque<uint64_t> write_beat_cycles_;
  std::map<uint64_t, uint64_t> completion_beat_cycle_;
  std::vector<std::string> target_misses_;
  uint64_t measure_max_cycles_ = 0;
  double measure_min_share_ = 0.0;
  std::function<bool()> wait_until_;
  std::string wait_reason_;
  uint64_t last_progress_cycle_ = 0;

  bool parents_once_ = false;
  std::map<uint16_t, std::shared_ptr<Command>> kept_drafts_;
  std::set<uint16_t> unsure_drafts_;

  uint32_t expected_faults_ = 0;
  uint32_t faults_maybe_ = 0;
  uint32_t error_statuses_ = 0;
  uint32_t lost_errors_ = 0;
  uint64_t error_responses_at_reset_ = 0;
  std::deque<PageRead> page_reads_;
  bool page_read_active_ = false;
  uint32_t tree_dumps_ = 0;
  uint64_t table_reads_ = 0;
  uint64_t table_writes_ = 0;
  uint64_t completions_ = 0;
  uint64_t order_checks_ = 0;
  uint64_t copies_committed_ = 0;
  uint64_t copies_undone_ = 0;
  unsigned failures_ = 0;
  bool finished_ = false;
  bool final_started_ = false;
  bool final_checked_ = false;
  bool assertion_reported_ = false;

  std::shared_ptr<PortState> port_;
  std::shared_ptr<LimitState> limits_;
  SchedState sched_;
  TallyState tally_;
  std::array<SpillTrack, kTenants> spill_track_{};
  AttributeRegisters access_registers_;
  std::array<uint64_t, kAccessClasses> access_bursts_{};
  uint64_t access_either_ = 0;
  uint64_t access_mismatches_ = 0;
  std::set<unsigned> access_required_;
};

}  // namespace yr
