# ============================================================================
# scenes.tcl : One timing mode and scene per corner
# ============================================================================

# A virtual clock has one latency in a mode. With both corners in one mode
# the port clock took the early tree of BC and the late tree of WC, so a
# path from an input port to an output port lost the spread of the two
# trees at BC hold and at WC setup. Each corner is given a mode of its own,
# with a copy of the step's constraints, so that the port clock of each
# corner follows the tree of that corner.
if { [llength [get_modes]] == [llength $::env(LAYOUT_CORNERS)] } {
  return
}

# Constraints of the step
set scene_constraints $::env(OBJECTS_DIR)/scenes.sdc
write_sdc -no_timestamp $scene_constraints

# Libraries of the other corners
foreach scene_corner $::env(LAYOUT_CORNERS) {
  foreach scene_library $::env(${scene_corner}_LIB_FILES) {
    if { [lsearch -exact $::env(LIB_FILES) $scene_library] < 0 } {
      read_liberty $scene_library
    }
  }
}

# Modes and scenes
foreach scene_corner $::env(LAYOUT_CORNERS) {
  read_sdc -mode $scene_corner $scene_constraints
}
foreach scene_corner $::env(LAYOUT_CORNERS) {
  define_scene $scene_corner -mode $scene_corner \
    -liberty $::env(${scene_corner}_LIB_FILES)
}

# The step writes the constraints of the mode of commands
set_mode [lindex $::env(LAYOUT_CORNERS) 0]

# The corners are named only now that the libraries are read, so that the
# step's own reports give each scene by name, as a report over several
# scenes must.
set ::env(CORNERS) $::env(LAYOUT_CORNERS)
