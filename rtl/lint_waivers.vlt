`verilator_config
// lpps_ing: PORT_INDEX is in the fixed port list but the ingress needs no port number
lint_off -rule UNUSEDPARAM -file "*rtl/lpps_ing.v" -match "*PORT_INDEX*"
