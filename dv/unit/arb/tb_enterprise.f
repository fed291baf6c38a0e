+define+TB_ARB_ENTERPRISE
-f dv/unit/arb/tb.f
