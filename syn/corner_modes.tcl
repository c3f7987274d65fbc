# Sourced by every step of the flow after it reads the design and its constraints, in place of
# the platform's wire values. It sets those values too.
#
# Each corner gets a mode of its own with the same constraints. Port delays are taken against a
# virtual clock that follows the clock tree, and a mode has one latency for that clock. With
# both corners in one mode the latency spanned both trees, so a fast-corner hold check at an
# output captured at the slow corner's tree, about 120 ps late, and every register output of
# kv_regs needed that much in hold buffers.

# MODES
# The stage's constraints go into both modes. The first named mode replaces the default one.
set corner_sdc [file join $::env(RESULTS_DIR) $sdc_file]
foreach {corner mode} $::env(CORNER_MODES) {
  read_sdc -mode $mode $corner_sdc
}

# SCENES
# The flow reads the libraries of the first corner (LIB_FILES) only. The first scene replaces
# the default scene, which those libraries time.
foreach {corner mode} $::env(CORNER_MODES) {
  set libs $::env([string toupper $corner]_LIB_FILES)
  foreach lib $libs {
    if {[lsearch -exact $::env(LIB_FILES) $lib] < 0} {
      read_liberty $lib
    }
  }
  define_scene $corner -mode $mode -liberty $libs
}
set_scene [lindex $::env(CORNER_MODES) 0]

# The flow's reports (power among them) go through CORNERS by name, and need a scene to time
# with once there are two. CORNERS stays unset until here, or the flow would make two scenes of
# its own in one mode before this file runs.
set ::env(CORNERS) [dict keys $::env(CORNER_MODES)]

# WIRES
source $::env(PLATFORM_DIR)/setRC.tcl
