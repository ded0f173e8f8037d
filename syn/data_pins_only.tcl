# Time data pins only before placement

# The reset net reaches every register unbuffered until placement repairs it, so its
# recovery and removal checks are switched off here and return in later steps.
set sta_recovery_removal_checks_enabled 0
