-F mem/sva.f
-F array/sva.f
-F ingress/sva.f
-F snoop/sva.f
-F bank/sva.f
-F axi/sva.f
-F regs/sva.f
-F top/sva.f
