interface rpe_prof_if;
  import rpe_pkg::*;

  root_store_t [        ROOTS-1:0] root;
  flag_store_t [FLAG_PROFILES-1:0] flag;
  tlv_store_t  [ TLV_PROFILES-1:0] tlv;

  modport cfg(output root, flag, tlv);
  modport ingress(input root);
  modport lane(input flag, tlv);
endinterface
