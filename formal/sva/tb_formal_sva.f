-f rtl/common/common.f
-f rtl/xp/xp.f
-f formal/sva/sva.f
