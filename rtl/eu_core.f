-f rtl/pkg/files.f
-f rtl/lib/files.f
-f rtl/if/files.f
-f rtl/ingress/files.f
-f rtl/precheck/files.f
-f rtl/bf/files.f
-f rtl/llr/files.f
-f rtl/ms/files.f
-f rtl/xor/files.f
-f rtl/out/files.f
-f rtl/enc/files.f
-f rtl/seq/files.f
-f rtl/rec/files.f
-f rtl/regs/files.f
-f rtl/patrol/files.f
rtl/top/eu_top.sv
