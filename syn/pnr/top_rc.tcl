source $::env(PLATFORM_DIR)/setRC.tcl

# The platform gives M8 no resistance, and the top level's grid lies on it, so the IR drop
# analysis of the final report stops. The value is that of the platform's extraction rules
# for a 0.04 um wire.
set_layer_rc -layer M8 -resistance 8.44656E-03
