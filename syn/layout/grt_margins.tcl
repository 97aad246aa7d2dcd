# Repair margins after global routing (PRE_GLOBAL_ROUTE_TCL, ingress only, see config.mk)

set ::env(HOLD_SLACK_MARGIN) 40
set ::env(SETUP_SLACK_MARGIN) 20
