// BC6H and BC7 partition, anchor and weight tables
package abt_bptc_tables_pkg;

endpackage
