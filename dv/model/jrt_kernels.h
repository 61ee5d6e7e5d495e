// Arithmetic kernels of the reference model, shared by the unit testbenches
#ifndef JRT_KERNELS_H
#define JRT_KERNELS_H

#include <cstdint>

namespace jrt {

// Ray records produced by setup, in the space the ray is in
struct SetupRecord {
  uint32_t org[3];    // origin bits
  uint32_t dir[3];    // direction bits after the subnormal flush
  uint32_t inv[3];    // div_rne(1.0, dir)
  int kx, ky, kz;
  uint32_t sx, sy, sz;
};

struct NodeChildResult {
  bool pass;
  uint32_t entry;     // FP32 entry distance before the stack rounding
  uint32_t exit;
};

struct BoxResult {
  NodeChildResult child[4];
  int order[4];       // passing children, nearest first, then -1
  int passing;
  uint32_t entry_rd19[4];  // entry rounded down to 19 mantissa bits, by child
};

struct TriResult {
  bool candidate;     // neither missed nor skipped
  bool missed;
  bool skipped;
  uint32_t t_num, det, u_num, v_num;   // T, det, U, V
  bool front;
  bool opaque;
};

// node: the 64-byte record, little-endian bytes
SetupRecord setup(const uint32_t org[3], const uint32_t dir[3]);
BoxResult box_test(const uint8_t node[64], const SetupRecord &ray,
                   uint32_t tmin, uint32_t tcull);
// tri: the 64-byte triangle record; inst_flags and ray_flags as in the spec
TriResult tri_test(const uint8_t tri[64], const SetupRecord &ray,
                   uint32_t ray_flags, uint32_t inst_flags);
// Exact compare of T1/det1 against T2/det2: -1, 0 or +1
int compare_ratio(uint32_t t1, uint32_t det1, uint32_t t2, uint32_t det2);
// Reciprocal table entry R[i] and the FP32 upper bound of T / det built on it
uint32_t recip_entry(unsigned index);
uint32_t cull_bound(uint32_t t_num, uint32_t det);
uint32_t cull_refresh(uint32_t old_cull, uint32_t t_num, uint32_t det);

// Stack form of an entry distance: rounded toward -inf to 19 mantissa bits
uint32_t round_entry_rd19(uint32_t entry);
// World-to-object transform of the instance record inst; false when the
// instance is skipped for an infinite, NaN or too short transformed ray
bool instance_transform(const uint8_t inst[64], const uint32_t org[3],
                        const uint32_t dir[3], uint32_t org_out[3],
                        uint32_t dir_out[3]);

}  // namespace jrt

#endif
