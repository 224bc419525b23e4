-F pkg/pkg.f
-F common/common.f
-F hub/access.f
-F hub/sched.f
-F hub/hub.f
-F collar/collar.f
amb_top.sv
