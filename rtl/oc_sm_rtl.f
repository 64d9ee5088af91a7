-F pkg/oc_pkg.f
-F common/oc_common.f
-F launch/oc_launch.f
-F fetch/oc_fetch.f
-F issue/oc_issue.f
-F collect/oc_collect.f
-F exec/oc_exec.f
-F lsu/oc_lsu.f
-F l1/oc_l1.f
-F top/oc_top.f
