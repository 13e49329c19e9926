# Time through the asynchronous clear and preset pins of the registers. The
# flow sources this file inside a procedure, so the timer's variable is named
# in the global namespace.
set ::sta_preset_clear_arcs_enabled 1
