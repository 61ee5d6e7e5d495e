// Ray traversal of the reference model
#include "jrt_model.h"

#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>

#include "jrt_softfloat.h"

namespace jrt {

namespace {

constexpr uint64_t kAddressMask = (uint64_t(1) << 48) - 1;
constexpr uint32_t kNoInstance = 0xFFFFFFFFu;
constexpr uint32_t kCodeNode = 0;
constexpr uint32_t kCodeInstance = 9;

uint32_t load32(const uint8_t *bytes) {
  return uint32_t(bytes[0]) | (uint32_t(bytes[1]) << 8) |
         (uint32_t(bytes[2]) << 16) | (uint32_t(bytes[3]) << 24);
}

uint64_t load64(const uint8_t *bytes) {
  return uint64_t(load32(bytes)) | (uint64_t(load32(bytes + 4)) << 32);
}

struct StackEntry {
  uint32_t offset;
  uint32_t code;
  uint32_t distance;
};

struct BestHit {
  bool valid = false;
  uint32_t t = 0, det = 0, u = 0, v = 0;
  uint32_t primitive = 0;
  uint32_t instance = kNoInstance;
  bool front = false;
};

// Everything one traversal needs; the steps below follow the specification
class Traversal {
 public:
  Traversal(const Memory &memory, const ModelOptions &options, const ContextConfig &context,
            const RayRequest &ray, const DecisionFn &decide, Prediction &out)
      : memory_(memory), options_(options), context_(context), ray_(ray), decide_(decide),
        out_(out) {}

  void run();

 private:
  enum class Next { kItem, kPop, kDone };

  bool read(uint64_t base, uint32_t offset, Record &record);
  Next box_step(uint32_t offset);
  Next leaf_step(uint32_t offset, uint32_t count);
  Next instance_step(uint32_t offset);
  Next pop();
  bool push(const StackEntry &entry);
  bool commit(const TriResult &candidate, uint32_t primitive, bool &finished);
  void finish(uint32_t status);
  void trace(const char *format, ...) const;

  const SetupRecord &records() const { return object_space_ ? object_ : world_; }
  uint64_t base() const { return object_space_ ? blas_base_ : context_.root; }

  const Memory &memory_;
  const ModelOptions &options_;
  const ContextConfig &context_;
  const RayRequest &ray_;
  const DecisionFn &decide_;
  Prediction &out_;

  SetupRecord world_{};
  SetupRecord object_{};
  bool object_space_ = false;
  uint64_t blas_base_ = 0;
  uint32_t instance_id_ = kNoInstance;
  uint32_t instance_flags_ = 0;
  size_t boundary_ = 0;
  std::vector<StackEntry> stack_;
  unsigned spilled_ = 0;
  BestHit best_;
  bool best_changed_ = false;
  uint32_t cull_ = 0;
  StackEntry item_{0, kCodeNode, 0};
  bool done_ = false;
};

void Traversal::trace(const char *format, ...) const {
  if (!options_.trace) return;
  va_list args;
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
}

bool Traversal::read(uint64_t base, uint32_t offset, Record &record) {
  uint64_t address = (base + uint64_t(offset) * 64) & kAddressMask;
  out_.reads.push_back(address);
  if (options_.error_addresses.count(address)) {
    trace("  read %012" PRIx64 " error\n", address);
    finish(kMemError);
    return false;
  }
  if (!memory_.read(address, record)) {
    if (options_.unmapped_is_error) {
      trace("  read %012" PRIx64 " unmapped\n", address);
      finish(kMemError);
      return false;
    }
    record.fill(0);
  }
  return true;
}

void Traversal::finish(uint32_t status) {
  ResultRecord &r = out_.final;
  r = ResultRecord();
  r.status = status;
  r.tag = ray_.tag();
  r.context = ray_.context();
  if (status == kHit) {
    r.t = div_rne(best_.t, best_.det);
    r.u = div_rne(best_.u, best_.det);
    r.v = div_rne(best_.v, best_.det);
    r.primitive = best_.primitive;
    r.instance = best_.instance;
    r.front = best_.front;
  }
  trace("  finish %s\n", status_name(status));
  done_ = true;
}

bool Traversal::push(const StackEntry &entry) {
  if (stack_.size() >= kStackCapacity) {
    finish(kStackOverflow);
    return false;
  }

  // The on-chip ring holds eight entries, so a ninth sends its eight oldest out as one block
  if (stack_.size() == 8 * spilled_ + 8) {
    SpillBlock block;
    block.block = spilled_;
    for (unsigned i = 0; i < 8; i++) {
      const StackEntry &e = stack_[8 * spilled_ + i];
      block.entries[i] = e.offset | (uint64_t(e.code & 0xF) << 32) | (uint64_t(e.distance >> 4) << 36);
    }
    out_.spills.push_back(block);
    spilled_++;
  }
  stack_.push_back(entry);
  if (stack_.size() > out_.max_depth) out_.max_depth = unsigned(stack_.size());
  return true;
}

Traversal::Next Traversal::box_step(uint32_t offset) {
  Record node;
  if (!read(base(), offset, node)) return Next::kDone;
  out_.box_steps++;

  // Malformed meta or an instance below an instance
  for (int c = 0; c < 4; c++) {
    uint8_t meta = node[40 + c];
    if ((meta & 0xE0) != 0 || (object_space_ && (meta & 3) == 3)) {
      trace("  node %u malformed child %d meta %02x\n", offset, c, meta);
      finish(kBvhError);
      return Next::kDone;
    }
  }

  BoxResult box = box_test(node.data(), records(), ray_.tmin(), cull_);
  trace("  box %s %u: %d pass\n", object_space_ ? "obj" : "world", offset, box.passing);
  if (box.passing == 0) return Next::kPop;

  // Farthest first, the nearest is taken next
  for (int i = box.passing - 1; i >= 0; i--) {
    int c = box.order[i];
    uint8_t meta = node[40 + c];
    uint32_t type = meta & 3;
    StackEntry entry;
    entry.offset = load32(node.data() + 48 + 4 * c);
    entry.code = type == 1 ? kCodeNode : (type == 2 ? ((meta >> 2) & 7) + 1 : kCodeInstance);
    entry.distance = box.entry_rd19[c];
    if (i == 0) {
      item_ = entry;
    } else if (!push(entry)) {
      return Next::kDone;
    }
  }
  return Next::kItem;
}

bool Traversal::commit(const TriResult &candidate, uint32_t primitive, bool &finished) {
  finished = false;
  if (compare_ratio(candidate.t_num, candidate.det, ray_.tmin(), kOne) < 0) return false;
  bool wins;
  if (!best_.valid) {
    wins = compare_ratio(candidate.t_num, candidate.det, ray_.tmax(), kOne) <= 0;
  } else {
    int order = compare_ratio(candidate.t_num, candidate.det, best_.t, best_.det);
    wins = order < 0 ||
           (order == 0 && (primitive < best_.primitive ||
                           (primitive == best_.primitive && instance_id_ < best_.instance)));
  }
  if (!wins) return false;

  BestHit hit;
  hit.valid = true;
  hit.t = candidate.t_num;
  hit.det = candidate.det;
  hit.u = candidate.u_num;
  hit.v = candidate.v_num;
  hit.primitive = primitive;
  hit.instance = instance_id_;
  hit.front = candidate.front;
  bool terminate_on_first = (ray_.flags() & 4u) != 0;

  if (candidate.opaque) {
    best_ = hit;
    best_changed_ = true;
    trace("    opaque winner prim %u\n", primitive);
    if (terminate_on_first) finished = true;
    return true;
  }

  // Any-hit: report, park and take the shader's decision
  ResultRecord record;
  record.status = kAnyHit;
  record.tag = ray_.tag();
  record.context = ray_.context();
  record.front = hit.front;
  record.t = div_rne(hit.t, hit.det);
  record.u = div_rne(hit.u, hit.det);
  record.v = div_rne(hit.v, hit.det);
  record.primitive = primitive;
  record.instance = instance_id_;
  unsigned index = unsigned(out_.anyhits.size());
  out_.anyhits.push_back(record);
  uint32_t decision = decide_ ? decide_(record, index) : 1;
  trace("    anyhit prim %u decision %u\n", primitive, decision);
  if (decision > 2) {
    fprintf(stderr, "model: decision %u is not 0, 1 or 2\n", decision);
    std::abort();
  }
  if (decision == 0) return false;
  best_ = hit;
  best_changed_ = true;
  if (decision == 2 || terminate_on_first) finished = true;
  return true;
}

Traversal::Next Traversal::leaf_step(uint32_t offset, uint32_t count) {
  best_changed_ = false;
  for (uint32_t i = 0; i < count; i++) {
    Record tri;
    if (!read(base(), offset + i, tri)) return Next::kDone;
    out_.triangle_tests++;
    TriResult result = tri_test(tri.data(), records(), ray_.flags(), instance_flags_);
    if (!result.candidate) continue;
    bool finished = false;
    commit(result, load32(tri.data() + 36), finished);
    if (finished) {
      finish(kHit);
      return Next::kDone;
    }
  }

  // Culling refresh at the leaf end
  if (best_changed_) {
    cull_ = cull_refresh(cull_, best_.t, best_.det);
    trace("  cull %08x\n", cull_);
  }
  return Next::kPop;
}

Traversal::Next Traversal::instance_step(uint32_t offset) {
  Record inst;
  if (!read(context_.root, offset, inst)) return Next::kDone;
  uint64_t blas = load64(inst.data() + 48);
  if ((blas & 0x3F) != 0 || (blas >> 48) != 0) {
    trace("  instance %u malformed base %016" PRIx64 "\n", offset, blas);
    finish(kBvhError);
    return Next::kDone;
  }
  uint8_t mask = inst[60];
  if ((mask & ray_.mask()) == 0) {
    trace("  instance %u masked\n", offset);
    return Next::kPop;
  }

  // Transform the request's origin and direction
  uint32_t org[3], dir[3], obj_org[3], obj_dir[3];
  for (int i = 0; i < 3; i++) {
    org[i] = ray_.org(i);
    dir[i] = ray_.dir(i);
  }
  if (!instance_transform(inst.data(), org, dir, obj_org, obj_dir)) {
    trace("  instance %u skipped by transform\n", offset);
    return Next::kPop;
  }
  object_ = setup(obj_org, obj_dir);
  object_space_ = true;
  blas_base_ = blas;
  instance_id_ = load32(inst.data() + 56);
  instance_flags_ = inst[61];
  boundary_ = stack_.size();
  out_.instance_entries++;
  trace("  enter instance %u id %u\n", offset, instance_id_);
  item_ = StackEntry{0, kCodeNode, 0};
  return Next::kItem;
}

Traversal::Next Traversal::pop() {
  while (true) {
    if (object_space_ && stack_.size() == boundary_) {
      object_space_ = false;
      instance_id_ = kNoInstance;
      instance_flags_ = 0;
      trace("  leave instance\n");
    }
    if (stack_.empty()) {
      finish(best_.valid ? kHit : kMiss);
      return Next::kDone;
    }
    if (spilled_ > 0 && stack_.size() == 8 * spilled_) {
      spilled_--;
      out_.fills++;
    }
    StackEntry entry = stack_.back();
    stack_.pop_back();
    if (fp_gt(entry.distance, cull_)) continue;
    item_ = entry;
    return Next::kItem;
  }
}

void Traversal::run() {
  uint32_t org[3], dir[3];
  for (int i = 0; i < 3; i++) {
    org[i] = ray_.org(i);
    dir[i] = ray_.dir(i);
  }
  world_ = setup(org, dir);
  cull_ = ray_.tmax();
  item_ = StackEntry{0, kCodeNode, 0};

  while (!done_) {
    Next next;
    if (item_.code == kCodeNode) {
      next = box_step(item_.offset);
    } else if (item_.code == kCodeInstance) {
      next = instance_step(item_.offset);
    } else {
      next = leaf_step(item_.offset, item_.code);
    }
    if (next == Next::kPop) pop();
  }
}

}  // namespace

const char *status_name(uint32_t status) {
  static const char *const names[] = {"HIT",       "MISS",      "ANYHIT",         "RETRY",
                                      "REJECTED",  "INVALID",   "MEM_ERROR",      "STACK_OVERFLOW",
                                      "BVH_ERROR", "ABORTED"};
  return status < 10 ? names[status] : "?";
}

bool Memory::read(uint64_t address, Record &record) const {
  auto found = records_.find(address);
  if (found == records_.end()) return false;
  record = found->second;
  return true;
}

bool Memory::save(const std::string &path) const {
  FILE *out = fopen(path.c_str(), "w");
  if (!out) return false;
  for (const auto &item : records_) {
    fprintf(out, "%012" PRIx64 " ", item.first);
    for (uint8_t byte : item.second) fprintf(out, "%02x", byte);
    fprintf(out, "\n");
  }
  return fclose(out) == 0;
}

bool Memory::load(const std::string &path) {
  std::ifstream in(path);
  if (!in) return false;
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string address_text, bytes_text;
    fields >> address_text >> bytes_text;
    if (bytes_text.size() != 128) return false;
    Record record;
    for (int i = 0; i < 64; i++) {
      record[i] = uint8_t(std::stoul(bytes_text.substr(2 * i, 2), nullptr, 16));
    }
    records_[std::stoull(address_text, nullptr, 16)] = record;
  }
  return true;
}

RayRequest RayRequest::make(const uint32_t org[3], const uint32_t dir[3], uint32_t tmin,
                            uint32_t tmax, uint32_t tag, uint32_t context, uint32_t flags,
                            uint32_t mask) {
  RayRequest r;
  for (int i = 0; i < 3; i++) {
    r.beat0[i] = org[i];
    r.beat0[3 + i] = dir[i];
  }
  r.beat0[6] = tmin;
  r.beat0[7] = tmax;
  r.beat1[0] = tag;
  r.beat1[1] = (context & 0xF) | ((flags & 0xFF) << 8) | ((mask & 0xFF) << 16);
  return r;
}

void ResultRecord::encode(uint32_t beat0[4], uint32_t beat1[4]) const {
  beat0[0] = tag;
  beat0[1] = (status & 0xF) | ((context & 0xF) << 4) | (front ? 0x100u : 0u) |
             ((slot & 0xFF) << 16) | ((sequence & 0xFF) << 24);
  beat0[2] = t;
  beat0[3] = primitive;
  beat1[0] = u;
  beat1[1] = v;
  beat1[2] = instance;
  beat1[3] = 0;
}

ResultRecord ResultRecord::decode(const uint32_t beat0[4], const uint32_t beat1[4]) {
  ResultRecord r;
  r.tag = beat0[0];
  r.status = beat0[1] & 0xF;
  r.context = (beat0[1] >> 4) & 0xF;
  r.front = (beat0[1] >> 8) & 1;
  r.slot = (beat0[1] >> 16) & 0xFF;
  r.sequence = (beat0[1] >> 24) & 0xFF;
  r.t = beat0[2];
  r.primitive = beat0[3];
  r.u = beat1[0];
  r.v = beat1[1];
  r.instance = beat1[2];
  return r;
}

bool ResultRecord::operator==(const ResultRecord &o) const {
  return status == o.status && tag == o.tag && context == o.context && front == o.front &&
         slot == o.slot && sequence == o.sequence && t == o.t && u == o.u && v == o.v &&
         primitive == o.primitive && instance == o.instance;
}

std::string ResultRecord::text() const {
  char buffer[200];
  snprintf(buffer, sizeof buffer,
           "%s tag %08x ctx %u t %08x u %08x v %08x prim %u inst %08x front %d", status_name(status),
           tag, context, t, u, v, primitive, instance, front ? 1 : 0);
  return buffer;
}

std::set<uint32_t> Prediction::allowed_after_error() const {
  return std::set<uint32_t>{final.status, kMemError, kAborted};
}

bool Prediction::allows_after_error(const ResultRecord &got) const {
  if (got.tag != final.tag || got.context != final.context) return false;
  if (got.status == final.status) return got == final;
  if (got.status != kMemError && got.status != kAborted) return false;
  ResultRecord empty;
  empty.status = got.status;
  empty.tag = got.tag;
  empty.context = got.context;
  return got == empty;
}

bool Model::ray_valid(const RayRequest &ray) {
  uint32_t largest = 0;
  for (int i = 0; i < 3; i++) {
    if (!fp_is_finite(ray.org(i)) || !fp_is_finite(ray.dir(i))) return false;
    uint32_t magnitude = ray.dir(i) & 0x7FFFFFFFu;
    if (magnitude > largest) largest = magnitude;
  }
  if (fp_is_nan(ray.tmin()) || fp_is_nan(ray.tmax())) return false;
  if (fp_lt(ray.tmin(), 0)) return false;
  if (fp_gt(ray.tmin(), ray.tmax())) return false;
  if (largest < (27u << 23)) return false;
  uint32_t flags = ray.flags();
  if ((flags & 3u) == 3u || (flags & 0x80u) != 0) return false;
  return true;
}

Prediction Model::predict(const ContextConfig &context, const RayRequest &ray,
                          const DecisionFn &decide) const {
  Prediction out;
  out.final.tag = ray.tag();
  out.final.context = ray.context();
  if (!ray_valid(ray)) {
    out.final.status = kInvalid;
    return out;
  }
  if (context.state != 1) {
    out.final.status = kRejected;
    return out;
  }
  Traversal traversal(memory_, options_, context, ray, decide, out);
  traversal.run();
  return out;
}

}  // namespace jrt
