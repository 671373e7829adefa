# Paths through preset and clear arcs

# Time the paths from a reset through the clear or preset arc of a flop into the logic after it.
# OpenSTA skips these arcs by default, and a reset asserted alone must reach the flops of the
# other reset domain within the cycle. The variable is set in the global namespace, because
# the flow sources its hooks inside a procedure.
set ::sta_preset_clear_arcs_enabled 1
