# one line for the unit, then one for each module inside it: name, copies
# in bht_top, and cells, flops and area of one copy
def base: sub("^\\\\"; "") | sub("\\$.*"; "");
def flops: [.num_cells_by_type // {} | to_entries[]
  | select(.key | test("^sg13g2_(s?df|dll)")) | .value] | add // 0;
.modules as $modules
| ($modules | to_entries | map({name: (.key | base),
    cells: .value.num_cells, flops: (.value | flops),
    area: (.value.area - ([.value.num_cells_by_type // {} | to_entries[]
      | select($modules["\\" + .key]) | .value * $modules["\\" + .key].area] | add // 0))})) as $local
| .design as $total
| "\($unit) \($copies) \($total.num_cells) \($total | flops) \($total.area | round)",
  ($local | map(select(.name != $unit)) | group_by(.name)[]
   | "  \(.[0].name) \(length * $copies) \(map(.cells) | add / length | round)"
     + " \(map(.flops) | add / length | round) \(map(.area) | add / length | round)")
