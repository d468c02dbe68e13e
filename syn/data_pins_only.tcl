# Data pin timing before placement

# Skip recovery and removal checks. The reset net is not buffered until
# placement, so its unbuffered fanout would swamp the data paths.
set sta_recovery_removal_checks_enabled 0
