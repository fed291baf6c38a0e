# Hook after the detailed route: laypnr's finish_route mends the markers
# that the router's passes left, and the report is written again from the
# mended layout, so that the report check reads what is really there.
set left [finish_route]
puts "route_finish: finish_route leaves $left markers"
detailed_route -check_only -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt
