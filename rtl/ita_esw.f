-F pkg/pkg.f
-F common/common.f
-F ctl/ctl.f
-F ing/ing.f
-F prs/prs.f
-F em/em.f
-F lpm/lpm.f
-F rsv/rsv.f
-F bm/bm.f
-F qm/qm.f
-F mcr/mcr.f
-F sch/sch.f
-F ped/ped.f
-F obs/obs.f
-F top/top.f
