bind rzf_seq_issue rzf_formal_seq_ktile u_formal_ktile (.*);
