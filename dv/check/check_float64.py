#!/usr/bin/env python3
"""Float64 brute-force intersector over all triangles, checked against the model's results."""

import argparse
import glob
import os
import struct
import sys

import numpy as np

HIT, MISS = 0, 1
NO_INSTANCE = 0xFFFFFFFF
TOLERANCE = 2.0 ** -14
GRAZING_TOLERANCE = 2.0 ** -18


def f32(word):
    return struct.unpack("<f", struct.pack("<I", int(word, 16)))[0]


def decision_for(primitive, instance):
    """Same accept (1) or ignore (0) rule as the model's check driver."""
    h = (primitive * 0x9E3779B1 + instance * 0x85EBCA77) & 0xFFFFFFFF
    return (h >> 16) & 1


class Group:
    """Triangles seen through one transform: the world, or one instance."""

    def __init__(self, triangles, matrix=None, instance_id=NO_INSTANCE, mask=0xFF, flags=0):
        self.v0 = np.array([t[2][0] for t in triangles], dtype=np.float64).reshape(-1, 3)
        self.v1 = np.array([t[2][1] for t in triangles], dtype=np.float64).reshape(-1, 3)
        self.v2 = np.array([t[2][2] for t in triangles], dtype=np.float64).reshape(-1, 3)
        self.primitive = np.array([t[0] for t in triangles], dtype=np.int64)
        self.opaque = np.array([t[1] for t in triangles], dtype=bool)
        self.edge1 = self.v1 - self.v0
        self.edge2 = self.v2 - self.v0
        self.instance_id = instance_id
        self.mask = mask
        self.flags = flags
        if matrix is None:
            matrix = np.hstack([np.eye(3), np.zeros((3, 1))])
        self.matrix = matrix
        self.linear = matrix[:, :3]
        self.back = np.linalg.inv(self.linear)

    def to_object(self, origin, direction):
        return self.linear @ origin + self.matrix[:, 3], self.linear @ direction

    def to_world(self, point):
        return self.back @ (point - self.matrix[:, 3])

    def world_vertices(self):
        return [np.array([self.to_world(p) for p in v]) for v in (self.v0, self.v1, self.v2)]

    def intersect(self, origin, direction):
        """Moller-Trumbore over every triangle: t, u, v, det and the hit mask."""
        pvec = np.cross(direction, self.edge2)
        det = np.einsum("ij,ij->i", self.edge1, pvec)
        with np.errstate(divide="ignore", invalid="ignore"):
            inverse = 1.0 / det
            tvec = origin - self.v0
            u = np.einsum("ij,ij->i", tvec, pvec) * inverse
            qvec = np.cross(tvec, self.edge1)
            v = (qvec @ direction) * inverse
            t = np.einsum("ij,ij->i", self.edge2, qvec) * inverse
            inside = (det != 0) & (u >= 0) & (v >= 0) & (u + v <= 1)
        return t, det, inside


def load_scene(path):
    world, blases, instances = [], {}, []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "W":
                coords = [f32(w) for w in fields[3:12]]
                world.append((int(fields[1]), int(fields[2]) == 1,
                              [coords[0:3], coords[3:6], coords[6:9]]))
            elif fields[0] == "B":
                coords = [f32(w) for w in fields[4:13]]
                blases.setdefault(int(fields[1]), []).append(
                    (int(fields[2]), int(fields[3]) == 1, [coords[0:3], coords[3:6], coords[6:9]]))
            elif fields[0] == "I":
                matrix = np.array([f32(w) for w in fields[5:17]], dtype=np.float64).reshape(3, 4)
                instances.append((int(fields[1]), int(fields[2]), int(fields[3]), int(fields[4]), matrix))
    groups = []
    if world:
        groups.append(Group(world))
    for blas, instance_id, mask, flags, matrix in instances:
        groups.append(Group(blases[blas], matrix, instance_id, mask, flags))
    extent = 0.0
    for group in groups:
        for vertices in group.world_vertices():
            if len(vertices):
                extent = max(extent, float(np.abs(vertices).max()))
    return groups, extent


def closest_hit(groups, ray):
    """The float64 closest hit under the ray's flags, masks and any-hit decisions."""
    best = None
    flags = ray["flags"]
    for group in groups:
        if group.instance_id != NO_INSTANCE and (group.mask & ray["mask"]) == 0:
            continue
        origin, direction = group.to_object(ray["org"], ray["dir"])
        t, det, inside = group.intersect(origin, direction)
        hit = inside & (t >= ray["tmin"]) & (t <= ray["tmax"])

        # Facing: det > 0 here means the ray runs against (v1 - v0) x (v2 - v0)
        front = det > 0
        if group.flags & 8:
            front = ~front
        if flags & 1:
            opaque = np.ones_like(group.opaque)
        elif flags & 2:
            opaque = np.zeros_like(group.opaque)
        elif group.flags & 1:
            opaque = np.ones_like(group.opaque)
        elif group.flags & 2:
            opaque = np.zeros_like(group.opaque)
        else:
            opaque = group.opaque
        if not group.flags & 4:
            if flags & 8:
                hit &= front
            if flags & 16:
                hit &= ~front
        if flags & 32:
            hit &= ~opaque
        if flags & 64:
            hit &= opaque
        for index in np.nonzero(hit & ~opaque)[0]:
            if decision_for(int(group.primitive[index]), group.instance_id) == 0:
                hit[index] = False
        if not hit.any():
            continue
        candidates = np.nonzero(hit)[0]
        index = candidates[np.argmin(t[candidates])]
        if best is None or t[index] < best[0]:
            best = (float(t[index]), int(group.primitive[index]), group.instance_id, group, index)
    return best


def segment_distance(point, start, end):
    edge = end - start
    length = float(edge @ edge)
    s = 0.0 if length == 0 else min(1.0, max(0.0, float((point - start) @ edge) / length))
    return float(np.linalg.norm(point - (start + s * edge)))


def edge_distance(group, index, ray):
    """World distance from the ray's crossing of the triangle's plane to its nearest edge."""
    origin, direction = group.to_object(ray["org"], ray["dir"])
    v0, v1, v2 = group.v0[index], group.v1[index], group.v2[index]
    normal = np.cross(v1 - v0, v2 - v0)
    denominator = float(normal @ direction)
    if denominator == 0:
        return float("inf")
    t = float(normal @ (v0 - origin)) / denominator
    point = group.to_world(origin + t * direction)
    corners = [group.to_world(v) for v in (v0, v1, v2)]
    return min(segment_distance(point, corners[a], corners[(a + 1) % 3]) for a in range(3))


def normal_projection(group, index, ray):
    """|d . n| in world space, with n the triangle's unit normal."""
    corners = [group.to_world(v) for v in (group.v0[index], group.v1[index], group.v2[index])]
    normal = np.cross(corners[1] - corners[0], corners[2] - corners[0])
    length = float(np.linalg.norm(normal))
    return 0.0 if length == 0 else abs(float(normal @ ray["dir"])) / length


def find_triangle(groups, primitive, instance_id):
    for group in groups:
        if group.instance_id != instance_id:
            continue
        found = np.nonzero(group.primitive == primitive)[0]
        if len(found):
            return group, int(found[0])
    return None, None


def check_case(scene_path, rays_path, limit):
    groups, extent = load_scene(scene_path)
    name = os.path.basename(rays_path)
    passed = failed = allowed = 0
    with open(rays_path) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0] != "R":
                continue
            status = int(fields[13])
            if fields[12] != "1" or status not in (HIT, MISS):
                continue
            ray = {
                "org": np.array([f32(w) for w in fields[2:5]]),
                "dir": np.array([f32(w) for w in fields[5:8]]),
                "tmin": f32(fields[8]),
                "tmax": f32(fields[9]),
                "flags": int(fields[10]),
                "mask": int(fields[11]),
            }
            model_t = f32(fields[14])
            model_prim = int(fields[17])
            model_inst = int(fields[18], 16)
            best = closest_hit(groups, ray)

            if status == MISS and best is None:
                passed += 1
                continue
            if status == HIT and best is not None and abs(model_t - best[0]) <= TOLERANCE * (1 + abs(best[0])):
                passed += 1
                continue

            # Same triangle on a grazing ray, where the error of t grows as 1 / |d . n|
            scale = max(extent, float(np.max(np.abs(ray["org"]))))
            if status == HIT and best is not None and (best[1], best[2]) == (model_prim, model_inst):
                projection = normal_projection(best[3], best[4], ray)
                if projection > 0 and abs(model_t - best[0]) <= GRAZING_TOLERANCE * scale / projection:
                    passed += 1
                    continue

            # Disagreement: allowed only near an edge of a triangle involved, or near
            # the origin of a ray that starts on a surface
            near = TOLERANCE * scale
            distances = []
            if best is not None:
                distances.append(edge_distance(best[3], best[4], ray))
            if status == HIT:
                group, index = find_triangle(groups, model_prim, model_inst)
                distances.append(edge_distance(group, index, ray) if group else float("inf"))
            for t_hit in ([best[0]] if best is not None else []) + ([model_t] if status == HIT else []):
                distances.append(abs(t_hit) * float(np.linalg.norm(ray["dir"])))
            ok = min(distances) <= near
            model_text = f"HIT t {model_t:.9g} prim {model_prim} inst {model_inst:#x}" if status == HIT else "MISS"
            float64_text = f"HIT t {best[0]:.9g} prim {best[1]} inst {best[2]:#x}" if best else "MISS"
            if ok:
                allowed += 1
                passed += 1
            else:
                failed += 1
            if (not ok) or allowed <= limit:
                print(f"  {name} ray {fields[1]} {'allowed near an edge or the origin' if ok else 'FAIL'}: "
                      f"model {model_text}, float64 {float64_text}, distance {min(distances):.3g} "
                      f"(limit {near:.3g}) org {' '.join(fields[2:5])} dir {' '.join(fields[5:8])} "
                      f"tmin {fields[8]} tmax {fields[9]} flags {fields[10]} mask {fields[11]}")
    return passed, failed, allowed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, help="folder with caseN.scene and caseN.rays")
    parser.add_argument("--seed", default="?")
    parser.add_argument("--show", type=int, default=3, help="allowed disagreements printed per case")
    args = parser.parse_args()

    total_passed = total_failed = total_allowed = 0
    cases = sorted(glob.glob(os.path.join(args.dir, "case*.rays")))
    for rays_path in cases:
        scene_path = rays_path[:-len(".rays")] + ".scene"
        passed, failed, allowed = check_case(scene_path, rays_path, args.show)
        total_passed += passed
        total_failed += failed
        total_allowed += allowed
    if not cases:
        print("float64: no cases found")
        total_failed += 1
    print(f"float64: {len(cases)} cases, {total_allowed} allowed disagreements near edges or origins")
    if total_failed:
        print(f"float64: seed {args.seed}")
    print(f"float64: {total_passed} passed, {total_failed} failed")
    return 1 if total_failed else 0


if __name__ == "__main__":
    sys.exit(main())
