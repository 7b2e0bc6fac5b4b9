-f rtl/lgs_common.f
