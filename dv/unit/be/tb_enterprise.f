+define+TB_BE_ENTERPRISE
-f dv/unit/be/tb.f
