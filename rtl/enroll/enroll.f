rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/enroll/igp_enroll_majority.sv
rtl/enroll/igp_enroll.sv
