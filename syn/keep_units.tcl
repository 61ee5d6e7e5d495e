# Units kept as hierarchy in the whole design, and field groups in a ray buffer build
set unit_pattern {^jrt_\w+\$jrt_top\.u_\w+$}
set child_pattern {^jrt_(spill|mshr|node_cache_\w+)\$jrt_top\.}
set group_pattern {^jrt_ray_(field|seq)\$jrt_ray_buffer\.u_\w+$}
foreach module [tee -q -s result.string select -list-mod *] {
  if { [regexp $unit_pattern $module] || [regexp $child_pattern $module] ||
       [regexp $group_pattern $module] } {
    setattr -mod -set keep_hierarchy 1 $module
  }
}
