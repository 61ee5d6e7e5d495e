// Writes one generated scene as a memory image, a record dump and a scene text
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "jrt_scene.h"

using namespace jrt;

int main(int argc, char **argv) {
  SceneOptions scene;
  BuildOptions build;
  uint64_t base = 0x100000000ull;
  std::string out;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    const char *value = i + 1 < argc ? argv[i + 1] : "";
    if (arg == "--kind") {
      std::string kind = value;
      if (kind == "soup") scene.kind = SceneKind::kSoup;
      else if (kind == "grid") scene.kind = SceneKind::kGrid;
      else if (kind == "closed") scene.kind = SceneKind::kClosed;
      else if (kind == "axis") scene.kind = SceneKind::kAxisBoxes;
      else if (kind == "deep") scene.kind = SceneKind::kDeep;
      else if (kind == "instanced") scene.kind = SceneKind::kInstanced;
      else if (kind == "sphere") scene.kind = SceneKind::kSphere;
      else if (kind == "layers") scene.kind = SceneKind::kLayers;
      else {
        fprintf(stderr, "unknown kind %s\n", value);
        return 2;
      }
      i++;
    } else if (arg == "--seed") {
      scene.seed = strtoull(value, nullptr, 0);
      i++;
    } else if (arg == "--triangles") {
      scene.triangles = unsigned(strtoul(value, nullptr, 0));
      i++;
    } else if (arg == "--depth") {
      scene.depth = unsigned(strtoul(value, nullptr, 0));
      i++;
    } else if (arg == "--layer-size") {
      scene.layer_size = strtod(value, nullptr);
      i++;
    } else if (arg == "--leaf") {
      build.max_leaf = unsigned(strtoul(value, nullptr, 0));
      i++;
    } else if (arg == "--base") {
      base = strtoull(value, nullptr, 0);
      i++;
    } else if (arg == "--out") {
      out = value;
      i++;
    } else if (arg == "--chain") {
      build.chain = true;
    } else if (arg == "--mixed") {
      scene.mixed_opacity = true;
    } else {
      fprintf(stderr,
              "usage: %s --kind soup|grid|closed|axis|deep|instanced|sphere|layers [--seed N] [--triangles N]\n"
              "  [--layer-size X] [--depth N] [--leaf 1-8] [--chain] [--mixed] [--base ADDR] --out STEM\n",
              argv[0]);
      return 2;
    }
  }
  if (out.empty() || build.max_leaf < 1 || build.max_leaf > 8) {
    fprintf(stderr, "%s: --out is required and --leaf must be 1 to 8\n", argv[0]);
    return 2;
  }

  Scene generated = make_scene(scene);
  Image image;
  std::string error;
  if (!build_image(generated, build, base, image, error)) {
    fprintf(stderr, "%s: %s\n", argv[0], error.c_str());
    return 1;
  }
  FILE *dump = fopen((out + ".dump").c_str(), "w");
  bool ok = dump != nullptr && image.memory.save(out + ".image") &&
            write_scene_text(generated, out + ".scene");
  if (dump) {
    fputs(dump_image(image).c_str(), dump);
    fclose(dump);
  }
  if (!ok) {
    fprintf(stderr, "%s: cannot write %s.*\n", argv[0], out.c_str());
    return 1;
  }
  printf("%s: root %012" PRIx64 ", %zu records, %u nodes, %u boxes verified\n", generated.name.c_str(),
         image.root, image.memory.records().size(), image.nodes, image.boxes_checked);
  return 0;
}
