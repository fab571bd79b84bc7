// Performance monitor of the paths
#pragma once

#include <cstdint>
#include <ostream>
#include <string>
#include <vector>

#include "aoh_port.h"
#include "stim.h"

namespace aoh_model {

enum class PmKind : uint8_t { n_ebc, f_ebc, n_ds, f_ds, pjc_pos, pjc_neg };
constexpr int kPmKinds = 6;

class PmModel {
 public:
  explicit PmModel(const aoh::RunConfig& config);

  // Receive side
  void reset(double time_ns);
  void edge(double time_ns);
  void count(int head, CountKind kind, int value, double time_ns);
  void spe_start(int head);
  void path_record(int port, int head, double time_ns);
  void frame(int port, const FrameRecord& record, double h2_ns);

  // Register accesses of region 8, judged once every record is known
  void write(uint32_t offset, uint32_t data, double time_ns);
  void read(uint32_t offset, uint32_t value, double time_ns);
  void finish();

  void report(std::ostream& out) const;
  uint64_t failures() const { return failures_; }

 private:
  struct Event {
    double time_ns;
    int value;
  };
  struct Read {
    uint32_t offset;
    uint32_t value;
    double time_ns;
  };
  struct Clear {
    int head;
    uint32_t bits;
    double time_ns;
  };

  void fail(const std::string& what);
  int kind_of(uint32_t offset) const;
  bool near_edge(double time_ns) const;
  int second_of(double time_ns) const;
  void count_range(int head, int kind, double from_ns, double to_ns, uint64_t& low, uint64_t& high) const;
  void judge(const Read& read);
  void judge_pairs();
  uint32_t tca_at(int head, double time_ns, bool& sure) const;

  const aoh::RunConfig& config_;
  std::vector<bool> head_;
  std::vector<int> head_port_;
  std::vector<int> pending_b3_;
  std::vector<int> pending_rei_;
  std::vector<std::vector<Event>> events_[kPmKinds];
  std::vector<double> edges_;
  std::vector<Read> reads_;
  std::vector<Clear> clears_;
  uint32_t threshold_[kPmKinds] = {};
  std::vector<std::vector<std::pair<double, uint32_t>>> threshold_log_;
  bool finished_ = false;

  // Snapshot reads of each head, kind and second for the pair check
  struct SecondRead {
    int head;
    int kind;
    int second;
    uint32_t value;
  };
  std::vector<SecondRead> second_reads_;

  uint64_t failures_ = 0;
  uint64_t messages_ = 0;
  uint64_t reads_checked_ = 0;
  uint64_t reads_skipped_ = 0;
  uint64_t pairs_checked_ = 0;
  uint64_t summary_checked_ = 0;
  uint64_t straddled_ = 0;
  std::vector<std::string> splits_;
};

}  // namespace aoh_model
