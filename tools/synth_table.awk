# =============================================================================
# synth_table.awk : table of the synthesis report summaries
# =============================================================================
# The last summary is the joined top, when it exists.

function row(name, cells, area, flops, macros, marea, ws, estimate) {
  printf "%-16s %10s %12s %9s %7s %12s %10s %10s\n", name, cells, area, flops, macros, marea, ws, estimate
}

$1 == "summary" { name = $2; order[++count] = name; next }
$1 == "missing" { missing[name] = 1; next }
$1 == "cells"   { cells[name] = $2; next }
$1 == "area_um2" { area[name] = $2; next }
$1 == "flops"   { flops[name] = $2; next }
$1 == "macro"   { macros[name] += $3; marea[name] += $4; next }
$1 == "setup_ws_ps" { ws[name] = $2; next }
$1 == "estimate_ps" { estimate[name] = $2; next }
$1 == "joined"  { joined[name] = 1; next }
$1 == "between_ws_ps" { between[name] = $2; next }
$1 == "glue"    { glue_cells = $2; glue_area = $3; glue_flops = $4; next }

END {
  row("unit", "cells", "area_um2", "flops", "macros", "macro_um2", "setup_ws", "estimate")
  top = order[count]
  worst = ""
  for (i = 1; i < count; i++) {
    u = order[i]
    if (u in missing) { row(u, "-", "-", "-", "-", "-", "no netlist", "-"); continue }
    row(u, cells[u], sprintf("%.1f", area[u]), flops[u], macros[u] + 0, sprintf("%.1f", marea[u]), ws[u],
        estimate[u])
    sum_cells += cells[u]; sum_area += area[u]; sum_flops += flops[u]
    sum_macros += macros[u]; sum_marea += marea[u]
    if (worst == "" || ws[u] + 0 < worst + 0) worst = ws[u]
    have++
  }
  row("units", sum_cells, sprintf("%.1f", sum_area), sum_flops, sum_macros, sprintf("%.1f", sum_marea), worst, "-")
  if ((top in missing) && (top in joined)) {
    row("glue", glue_cells, sprintf("%.1f", glue_area), glue_flops, 0, "0.0", "-", estimate[top])
    row(top, sum_cells + glue_cells, sprintf("%.1f", sum_area + glue_area), sum_flops + glue_flops, sum_macros,
        sprintf("%.1f", sum_marea), (top in between) ? between[top] : "not timed", "-")
    if (top in between)
      printf "%s joined: the sums above are of the unit and glue netlists, and its slack is that of the paths between units\n", top
    else
      printf "%s joined but the paths between units are not timed: the sums above are of the unit and glue netlists\n", top
  } else if (top in missing) {
    printf "%s not joined: %d of %d units have a netlist, glue estimate %s ps\n", top, have, count - 1,
           estimate[top]
  } else {
    row("glue", cells[top] - sum_cells, sprintf("%.1f", area[top] - sum_area), flops[top] - sum_flops,
        macros[top] - sum_macros, sprintf("%.1f", marea[top] - sum_marea), "-", estimate[top])
    row(top, cells[top], sprintf("%.1f", area[top]), flops[top], macros[top] + 0,
        sprintf("%.1f", marea[top]), ws[top], "-")
  }
}
