// Scene generation and four-wide BVH building for the model and the testbenches
#ifndef JRT_SCENE_H
#define JRT_SCENE_H

#include <cstdint>
#include <string>
#include <vector>

#include "jrt_model.h"

namespace jrt {

struct Triangle {
  float v[3][3];
  uint32_t primitive;
  bool opaque = true;
};

struct Instance {
  float matrix[12];   // world-to-object, row-major 3x4
  uint32_t blas;      // index into Scene::blases
  uint32_t id;
  uint8_t mask;
  uint8_t flags;
};

// Single-level scenes have no instances and keep their triangles in world.
// Two-level scenes may still place triangles in the TLAS next to instances.
struct Scene {
  std::string name;
  std::vector<Triangle> world;
  std::vector<std::vector<Triangle>> blases;
  std::vector<Instance> instances;
  bool convex_closed = false;   // world is one closed convex mesh
  bool axis_aligned = false;    // every face lies on a coordinate plane
  double extent() const;        // largest coordinate magnitude in world space
};

enum class SceneKind { kSoup, kGrid, kClosed, kAxisBoxes, kDeep, kInstanced, kSphere, kTwoInstances, kLayers };

struct SceneOptions {
  SceneKind kind = SceneKind::kSoup;
  uint64_t seed = 1;
  unsigned triangles = 512;     // soup and layer sizes
  unsigned depth = 40;          // triangles of a deep scene, one per level
  bool mixed_opacity = false;   // random geometry opaque flags
  double layer_size = 0.0625;   // largest corner offset from a layer triangle's center, per axis
};

Scene make_scene(const SceneOptions &options);

struct BuildOptions {
  unsigned max_leaf = 4;   // 1 to 8 triangles per leaf
  unsigned bins = 16;
  bool chain = false;      // one internal child per node, the rest leaves
};

struct Image {
  Memory memory;
  uint64_t root = 0;                  // TLAS base
  std::vector<uint64_t> blas_bases;
  std::vector<uint64_t> node_addresses;
  unsigned nodes = 0;
  unsigned max_node_depth = 0;
  unsigned boxes_checked = 0;         // quantized boxes verified to contain their child
};

// Builds every BVH and lays it out from base; returns false (with a message)
// if a quantized box fails to contain its child
bool build_image(const Scene &scene, const BuildOptions &options, uint64_t base, Image &image,
                 std::string &error);

// Human-readable dump of every record reachable from the image's root
std::string dump_image(const Image &image);

// Plain-text scene for the float64 checker
bool write_scene_text(const Scene &scene, const std::string &path);

}  // namespace jrt

#endif
