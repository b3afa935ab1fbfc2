// Tests of the top-level testbench, one class per feature over the environment
package ipn_tests_pkg;
  import ipn_tb_pkg::*;
  import ipn_tb_env_pkg::*;

  `include "ipn_tests_posted.sv"
  `include "ipn_tests_malformed.sv"
  `include "ipn_tests_read.sv"
  `include "ipn_tests_completion.sv"
  `include "ipn_tests_commit.sv"
  `include "ipn_tests_oneway.sv"
  `include "ipn_tests_lut.sv"
  `include "ipn_tests_doorbell.sv"
  `include "ipn_tests_registers.sv"
  `include "ipn_tests_audit.sv"
  `include "ipn_tests_reset.sv"
  `include "ipn_tests_perf.sv"
  `include "ipn_tests_tags.sv"
  `include "ipn_tests_ext_tag.sv"
  `include "ipn_tests_stress.sv"

`define IPN_OWNER(feature) \
    if (feature::owns(name)) begin \
      feature owner = new(); \
      env = owner; \
    end else

  // The environment of the feature that owns +test=, or a bare one, which reports the name
  // as unknown
  function automatic ipn_env make_env(virtual ipn_port_if host, virtual ipn_port_if secure,
                                      virtual ipn_mgmt_if mgmt);
    string name = ipn_env::plusarg_test();
    ipn_env env;
    `IPN_OWNER(ipn_tests_posted)
    `IPN_OWNER(ipn_tests_malformed)
    `IPN_OWNER(ipn_tests_read)
    `IPN_OWNER(ipn_tests_completion)
    `IPN_OWNER(ipn_tests_commit)
    `IPN_OWNER(ipn_tests_oneway)
    `IPN_OWNER(ipn_tests_lut)
    `IPN_OWNER(ipn_tests_doorbell)
    `IPN_OWNER(ipn_tests_registers)
    `IPN_OWNER(ipn_tests_audit)
    `IPN_OWNER(ipn_tests_reset)
    `IPN_OWNER(ipn_tests_perf)
    `IPN_OWNER(ipn_tests_tags)
    `IPN_OWNER(ipn_tests_ext_tag)
    `IPN_OWNER(ipn_tests_stress)
    env = new();
    env.connect(host, secure, mgmt);
    return env;
  endfunction

`undef IPN_OWNER
endpackage
