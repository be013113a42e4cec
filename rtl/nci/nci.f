rtl/nci/eu_nci_pkg.sv
rtl/nci/eu_nci_acc.sv
rtl/nci/eu_nci_sweep.sv
rtl/nci/eu_nci_wout.sv
rtl/nci/eu_nci.sv
