# units in columns, left to right, each a stack of rows, bottom to top, with the
# orientation of every unit; the quads face the spine, the slices the memory switch
set top_plan_columns {
  {
    {{g_quad[0].u_quad R0}}
    {{g_quad[1].u_quad MX}}
  }
  {
    {{u_trace R0}}
    {{u_cache_switch R0}}
    {{g_icache[0].u_icache R0}}
    {{u_ctrl R0} {u_lite_iso R0} {u_barrier R0} {u_barrier_tree R0}}
  }
  {
    {{g_slice[0].u_slice R0}}
    {{u_mesh_if R0} {u_mem_switch R0} {u_block_engine R0}}
    {{g_slice[1].u_slice MX}}
  }
  {
    {{g_bank[0].u_bank R0}}
    {{u_router R0} {u_axi_iso R0}}
    {{g_bank[1].u_bank R0}}
  }
}

# channels in um: between the core edge and the units, between columns, between the rows of
# each column and between the units of a row. The quads' wires to the spine take the first
# column channel and the one between the quads
set top_plan_edge 30
set top_plan_column_gaps {70 50 50}
set top_plan_row_gaps {80 40 40 40}
set top_plan_unit_gap 30

# placement grid: the M5 and M7 pitches and the site width in x, the row height in y
set top_plan_grid_x 0.864
set top_plan_grid_y 0.27

proc top_plan_snap {value grid} {
  return [expr {round(ceil($value / $grid - 1e-6)) * $grid}]
}

# sizes: dict of instance name to {width height}; returns the core size {width height} and
# a dict of instance name to {x y orientation}, relative to the lower left core corner
proc top_plan {sizes} {
  global top_plan_columns top_plan_edge top_plan_column_gaps top_plan_row_gaps \
    top_plan_unit_gap top_plan_grid_x top_plan_grid_y

  # column widths and heights
  set columns {}
  foreach column $top_plan_columns row_gap $top_plan_row_gaps {
    set width 0.0
    set height 0.0
    set rows {}
    foreach row $column {
      set row_width [expr {-$top_plan_unit_gap}]
      set row_height 0.0
      foreach entry $row {
        lassign [dict get $sizes [lindex $entry 0]] unit_width unit_height
        set row_width [expr {$row_width + $top_plan_unit_gap + $unit_width}]
        set row_height [expr {max($row_height, $unit_height)}]
      }
      lappend rows [list $row $row_width $row_height]
      set width [expr {max($width, $row_width)}]
      set height [expr {$height + $row_height}]
    }
    set height [expr {$height + ([llength $column] - 1) * $row_gap}]
    lappend columns [list $rows $width $height $row_gap]
  }

  set core_width [expr {2 * $top_plan_edge}]
  set core_height 0.0
  foreach column $columns gap [concat $top_plan_column_gaps 0] {
    set core_width [expr {$core_width + [lindex $column 1] + $gap}]
    set core_height [expr {max($core_height, [lindex $column 2])}]
  }
  set core_height [expr {$core_height + 2 * $top_plan_edge}]
  set core_width [top_plan_snap $core_width $top_plan_grid_x]
  set core_height [top_plan_snap $core_height $top_plan_grid_y]

  # each column centred in height, each row and each unit centred in its column and row
  set places {}
  set x $top_plan_edge
  foreach column $columns gap [concat $top_plan_column_gaps 0] {
    lassign $column rows width height row_gap
    set y [expr {($core_height - $height) / 2.0}]
    foreach row $rows {
      lassign $row entries row_width row_height
      set unit_x [expr {$x + ($width - $row_width) / 2.0}]
      foreach entry $entries {
        lassign $entry name orient
        lassign [dict get $sizes $name] unit_width unit_height
        set unit_y [expr {$y + ($row_height - $unit_height) / 2.0}]
        dict set places $name [list [top_plan_snap $unit_x $top_plan_grid_x] \
          [top_plan_snap $unit_y $top_plan_grid_y] $orient]
        set unit_x [expr {$unit_x + $unit_width + $top_plan_unit_gap}]
      }
      set y [expr {$y + $row_height + $row_gap}]
    }
    set x [expr {$x + $width + $gap}]
  }
  return [list [list $core_width $core_height] $places]
}

# the instances of the plan and their modules
proc top_plan_masters {} {
  return {
    g_quad[0].u_quad alp_quad g_quad[1].u_quad alp_quad
    u_trace alp_trace u_cache_switch alp_cache_switch g_icache[0].u_icache alp_icache
    u_ctrl alp_ctrl u_lite_iso alp_axi_iso_lite u_barrier alp_barrier
    u_barrier_tree alp_barrier_tree
    g_slice[0].u_slice alp_slice g_slice[1].u_slice alp_slice u_mesh_if alp_mesh_if
    u_mem_switch alp_mem_switch u_block_engine alp_block_engine
    g_bank[0].u_bank alp_bank g_bank[1].u_bank alp_bank u_router alp_router
    u_axi_iso alp_axi_iso_master
  }
}

# run alone with the units' LEF files: prints the core width and height, for the make
# variables of the floorplan
if {[info exists argv0] && [file tail $argv0] eq [file tail [info script]]} {
  set master_sizes {}
  foreach path $argv {
    set channel [open $path]
    set text [read $channel]
    close $channel
    foreach {-> master width height} [regexp -all -inline \
        {MACRO\s+(\S+).*?SIZE\s+([\d.]+)\s+BY\s+([\d.]+)} $text] {
      dict set master_sizes $master [list $width $height]
    }
  }
  set sizes {}
  dict for {name master} [top_plan_masters] {
    if {![dict exists $master_sizes $master]} {
      puts stderr "top_plan: no LEF of $master"
      exit 1
    }
    dict set sizes $name [dict get $master_sizes $master]
  }
  lassign [top_plan $sizes] core
  puts [format "%.3f %.3f" {*}$core]
}
