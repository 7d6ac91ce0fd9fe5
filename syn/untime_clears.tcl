# Data pins only

# Leave recovery and removal out until the resizer has buffered the reset net
# after global placement. Unbuffered, its thousands of clears would lead the
# timing-driven floorplan repair and placement.
set ::sta_recovery_removal_checks_enabled 0
