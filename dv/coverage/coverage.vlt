`verilator_config

coverage_off -file "*/dv/*"
coverage_off -file "dv/*"
coverage_off -file "*/rtl/common/asap7/*"
coverage_off -file "rtl/common/asap7/*"
