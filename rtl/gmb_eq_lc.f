// Line-card build, paths relative to this list
pkg/gmb_pkg.sv
-F common/common.f
-F frm/frm.f
-F teq/teq.f
-F feq/feq.f
-F cor/cor.f
-F slv/slv.f
-F trk/trk.f
-F ctl/ctl.f
-F top/top.f
