# Recovery and removal checks stay off until the reset tree is buffered in
# the resize step, because its unbuffered fan-out of some 48,000 flops would
# otherwise lead every repair before then.
set ::sta_recovery_removal_checks_enabled 0
