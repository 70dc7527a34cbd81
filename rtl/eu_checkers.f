-f rtl/lib/checkers.f
-f rtl/ingress/checkers.f
-f rtl/precheck/checkers.f
-f rtl/bf/checkers.f
-f rtl/llr/checkers.f
-f rtl/ms/checkers.f
-f rtl/xor/checkers.f
-f rtl/out/checkers.f
-f rtl/enc/checkers.f
-f rtl/seq/checkers.f
-f rtl/rec/checkers.f
-f rtl/regs/checkers.f
-f rtl/patrol/checkers.f
