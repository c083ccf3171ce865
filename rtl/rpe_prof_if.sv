interface rpe_prof_if;
  import rpe_pkg::*;

  root_store_t [        ROOTS-1:0] root;
  flag_store_t [FLAG_PROFILES-1:0] flag;
  tlv_store_t  [ TLV_PROFILES-1:0] tlv;
  hash_store_t [HASH_PROFILES-1:0] hash;

  // parity and membership copies of each hash profile agree, from the central check
  logic        [HASH_PROFILES-1:0] hash_good;

  modport cfg(output root, flag, tlv, hash, hash_good);
  modport ingress(input root);
  modport lane(input flag, tlv, hash, hash_good);
endinterface
