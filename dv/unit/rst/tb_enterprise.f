+define+TB_RST_ENTERPRISE
-f dv/unit/rst/tb.f
