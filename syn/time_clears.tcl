# Recovery and removal again

# Turn the checks back on before the floorplan writes its constraints. The
# written SDC carries this variable, and every later step and sign-off read
# that file, so a check left off here would stay off to the end.
set ::sta_recovery_removal_checks_enabled 1
