oc_issue.sv
