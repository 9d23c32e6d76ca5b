# Replaces the black-box instances in the top by ports, so that the part holds only the top's
# own logic. The ports are chosen bit by bit on a JSON copy of the top.
set glue_top $::env(DESIGN_NAME)
set glue_dir [file join $::env(OBJECTS_DIR) glue]
file mkdir $glue_dir

select -module $glue_top
write_json -selected [file join $glue_dir top.json]
select -clear

exec $::env(PYTHON_EXE) [file join [file dirname [info script]] glue.py] \
  [file join $glue_dir top.json] [file join $glue_dir glue.json] \
  [file join $::env(REPORTS_DIR) glue_ports.txt] $glue_top {*}$::env(SYNTH_BLACKBOXES)

delete $glue_top
read_json [file join $glue_dir glue.json]
hierarchy -check -top $glue_top
